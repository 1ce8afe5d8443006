# =============================================================================
# top_vtr_tests.py : closed-loop voltage trimming tests on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import math
import os
import random
import sys
from collections import Counter, defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
import regmap  # noqa: E402
from env import RegulatorConfig, TopConfig, TopEnv, as_int  # noqa: E402
from env.margin import (CORES_PER_CLUSTER, EMERGENCY_CODE, HINT_LEAD, LOWER_TARGET, UPPER_TARGET,  # noqa: E402
                        WARNING_CODE, MarginModel, MarginSettings, RailPlant, let_through)
from pmc_model import vtr  # noqa: E402
from pmc_model.droop import CLUSTERS, MONITORS_PER_CLUSTER  # noqa: E402
from pmc_model.estimator import domain_result, interval_mean, quotient, reciprocal  # noqa: E402
from pmc_model.sequencer import Row, make_row  # noqa: E402
from top_droop_tests import DroopBench, read, set_thresholds, write  # noqa: E402

LOG = logging.getLogger("cocotb.top_vtr")
LOG.setLevel(logging.INFO)

MASK32 = 0xFFFF_FFFF

# ---- Operating points and settings -------------------------------------------------

ENTRIES        = 32
ENTRY          = 20
SLOWER_ENTRY   = 16
INTERVAL       = 256
LIMIT          = 31
WINDOW_K       = 2
BACKOFF_B      = 2
HOLDOFF_H      = 2
WARNING_HELD   = 80
HOT_C          = 100.0
COOL_C         = 60.0
SEQ_FIELDS     = 28

# seq_trim_t as the design package lays it out
SEQ_TRIM_FIELDS = vtr.package_fields()
SEQ_TRIM_WIDTH  = sum(width for _, width in SEQ_TRIM_FIELDS)

# cycles from a back-off command to its request on a free channel
BACKOFF_FREE_CYCLES = 3

# A one-step trim move of the test regulator takes its settle time, one step
# and the acknowledge, and the channel adds a few cycles. 64 covers it with room.
MOVE_CYCLES    = 64


def pstate_table() -> list[Row]:
    """VID 40 + 3e and divider 8 + 7e, no nominal power, so every grant fits the requested entry."""
    return [make_row(40 + 3 * entry, 8 + 7 * entry, 0) for entry in range(ENTRIES)]


TABLES = {cluster: pstate_table() for cluster in range(CLUSTERS)}


def figure_line(text: str) -> None:
    print(text)
    LOG.info(text)
    path = os.environ.get("PMC_VTR_FIGURES_FILE")
    if path:
        with open(path, "a") as handle:
            handle.write(text + "\n")


def window_bound(steps: int, window: int, extra: int = 0) -> tuple[int, int]:
    """Counted windows and cycles that a convergence over the given number of steps may take.

    Every step takes one counted window, and one more is allowed for the
    noise of the last step (within one step of the prediction). A window
    starts again once the move before it has settled, which takes at most
    MOVE_CYCLES, and lasts at most K intervals from there. extra adds
    windows that end before the convergence starts, or hold-off windows.
    """
    windows = steps + 1 + extra
    return windows, windows * (window * INTERVAL + MOVE_CYCLES)


# =============================================================================
# Probe of pmc_vtr's ports and the sequencer's domain state
# =============================================================================


class UnitProbe:
    """Handles of the trim unit's ports, found by name in the simulated hierarchy.

    PMC_VTR_UNIT names the instance below pmc_top when the search finds none.
    """

    PORTS = ("strobe_i", "cluster_min_i", "warning_i", "emergency_i", "droop_busy_i", "seq_i", "clear_i",
             "cmd_o", "status_o")

    # pmc_seq ports that the trim memory depends on
    SEQ_PORTS = ("domain_status_o", "ack_timeout_o", "ready_timeout_o", "div_timeout_o", "commit_i", "commit_o")

    def __init__(self, dut) -> None:
        self.unit = self._find(dut)
        self.handles = {name: getattr(self.unit, name) for name in self.PORTS}
        self.sequencer = {name: getattr(dut.u_seq, name) for name in self.SEQ_PORTS}
        width = len(self.handles["seq_i"])
        if width != CLUSTERS * SEQ_TRIM_WIDTH:
            raise AssertionError(f"seq_i of the trim unit is {width} bits, the package's seq_trim_t gives "
                                 f"{CLUSTERS} x {SEQ_TRIM_WIDTH}")

    @staticmethod
    def _find(dut):
        override = os.environ.get("PMC_VTR_UNIT")
        if override:
            handle = dut
            for part in override.split("."):
                handle = getattr(handle, part)
            return handle
        found = []
        for child in dut:
            if isinstance(child, HierarchyObject) and not isinstance(child, HierarchyArrayObject) \
                    and "vtr" in child._name and hasattr(child, "cmd_o") and hasattr(child, "seq_i"):
                found.append(child)
        if len(found) != 1:
            raise AssertionError(f"trim unit not found uniquely below pmc_top ({[c._name for c in found]}); "
                                 "set PMC_VTR_UNIT")
        return found[0]

    def sample(self) -> dict[str, int]:
        values = {name: as_int(handle) for name, handle in self.handles.items()}
        values.update({name: as_int(handle) for name, handle in self.sequencer.items()})
        return values


class CycleSample:
    """Everything the checker needs of one cycle, sampled at its falling edge."""

    __slots__ = ("port_strobe", "unit", "seq", "commands", "goal", "known", "vid_low", "vid_high", "levels",
                 "ramping", "dividers", "req_valid", "req_ready", "req_rail", "req_vid", "ack_valid", "ack_rail",
                 "valid", "timeouts", "commits", "commit_done")

    def __init__(self, env: TopEnv, probe: UnitProbe) -> None:
        dut = env.dut
        self.port_strobe = as_int(dut.interval_strobe_o)
        self.unit = probe.sample()
        self.valid = all(value >= 0 for value in self.unit.values())
        seq_word = max(self.unit["seq_i"], 0)
        cmd_word = max(self.unit["cmd_o"], 0)
        status = max(self.unit["domain_status_o"], 0)
        self.seq = [vtr.SeqTrim.decode(seq_word >> (SEQ_TRIM_WIDTH * c), SEQ_TRIM_FIELDS) for c in range(CLUSTERS)]
        errors = [max(self.unit[name], 0) for name in ("ack_timeout_o", "ready_timeout_o", "div_timeout_o")]
        # rail timeouts first, then the divider timeout, per cluster
        self.timeouts = [(bool(errors[0] >> c & 1) or bool(errors[1] >> c & 1), bool(errors[2] >> c & 1))
                         for c in range(CLUSTERS)]
        self.commits = [bool(max(self.unit["commit_i"], 0) >> c & 1) for c in range(CLUSTERS)]
        # commit_rsp_t is done, refused, failed from the high bit
        self.commit_done = [bool(max(self.unit["commit_o"], 0) >> (3 * c + 2) & 1) for c in range(CLUSTERS)]
        codes = [(cmd_word >> (vtr.COMMAND_W * c)) & ((1 << vtr.COMMAND_W) - 1) for c in range(CLUSTERS)]
        # a code that is not one of the five stays negative and never matches a decision
        self.commands = [vtr.COMMAND_CODES.index(code) if code in vtr.COMMAND_CODES else -code for code in codes]
        fields = [(status >> (SEQ_FIELDS * c)) & ((1 << SEQ_FIELDS) - 1) for c in range(CLUSTERS)]
        self.goal = [(f >> 18) & 0x1F for f in fields]
        self.known = [bool(f >> 16 & 1) for f in fields]
        self.vid_low = [(f >> 8) & 0xFF for f in fields]
        self.vid_high = [f & 0xFF for f in fields]
        rails = env.regulator.rails
        self.levels = [rails[c].level for c in range(CLUSTERS)]
        self.ramping = [rails[c].target is not None for c in range(CLUSTERS)]
        self.dividers = [env.clock_generator.applied[c] for c in range(CLUSTERS)]
        self.req_valid = as_int(dut.vr_req_valid_o)
        self.req_ready = as_int(dut.vr_req_ready_i)
        self.req_rail = as_int(dut.vr_req_rail_o)
        self.req_vid = as_int(dut.vr_req_vid_o)
        self.ack_valid = as_int(dut.vr_ack_valid_i)
        self.ack_rail = as_int(dut.vr_ack_rail_i)

    def status_count(self, kind: str, cluster: int) -> int:
        word = max(self.unit["status_o"], 0)
        base = {"backoffs": 0, "raised": 256, "lowered": 512}[kind]
        return (word >> (base + 32 * cluster)) & MASK32


# =============================================================================
# Checker: the droop bench plus the trim unit and the sequencer's trim rules
# =============================================================================


class VtrBench(DroopBench):
    """Drives the monitor codes from the margin model and checks trimming every cycle.

    In every cycle the model of pmc_vtr takes the droop path model's minima,
    flags and busy bits, the interval strobe of the ports and the sequencer
    state seen on the unit's seq_i, and its command must equal cmd_o. The
    sequencer's next t must follow the command by its rules, a settled
    domain must sit on its wanted VID and divider, and register reads and
    refusals of the trimming registers must match the register model.
    """

    def __init__(self, env: TopEnv, margin: MarginModel, plant: RailPlant | None = None) -> None:
        self.margin = margin
        self.plant = plant
        self.forced: dict[int, int] = {}
        self.temperature_hook = None
        self.hint_history: deque[list[int]] = deque([[0] * 64] * (HINT_LEAD + 1), maxlen=HINT_LEAD + 1)
        super().__init__(env, stimulus=self._drive_codes, mode="")
        self.trim = vtr.TrimDecisionModel()
        self.memory = vtr.TrimMemory()
        self.probe = UnitProbe(env.dut)
        self.registers = model.RegisterModel()
        self.vtr_seen = 0
        self.vtr_samples: dict[int, CycleSample] = {}
        self.vtr_changes: dict[int, list] = defaultdict(list)
        self.vtr_clears: dict[int, int] = defaultdict(int)
        self.vtr_reads: dict[int, list] = defaultdict(list)
        self.resets: list[int] = []
        self.input_mismatches = 0
        self.command_mismatches = 0
        self.seq_mismatches = 0
        self.trim_checks = 0
        self.memory_mismatches = 0
        self.memory_checks = 0
        # results
        self.trims: list[list[tuple[int, int]]] = [[] for _ in range(CLUSTERS)]
        self.decisions: list[list[tuple[int, int, str]]] = [[] for _ in range(CLUSTERS)]
        self.window_ends: list[list[tuple[int, int, int]]] = [[] for _ in range(CLUSTERS)]
        self.warning_cycles = [0] * CLUSTERS
        self.emergency_cycles = [0] * CLUSTERS
        self.backoff_acks: list[list[int]] = [[] for _ in range(CLUSTERS)]
        # memory of the goal entry whenever it changes, and every action of the memory model
        self.memories: list[list[tuple[int, int, int]]] = [[] for _ in range(CLUSTERS)]
        self.memory_actions: list[list[tuple[int, str, int]]] = [[] for _ in range(CLUSTERS)]
        self.settled_cycles: list[list[tuple[int, bool]]] = [[] for _ in range(CLUSTERS)]
        self.window_reasons: list[list[tuple[int, str]]] = [[] for _ in range(CLUSTERS)]
        self.model_busy: list[list[tuple[int, bool]]] = [[] for _ in range(CLUSTERS)]
        self.requests: list[tuple[int, int, int]] = []
        self.latency_cases: list[dict] = []
        self.open_backoffs: list[dict] = []
        self.superseded = 0
        self.last_command_cycle = [None] * CLUSTERS
        self.previous: list[dict | None] = [None] * CLUSTERS
        # clusters whose tables the test commits, so their goal rows are TABLES
        self.committed = [False] * CLUSTERS
        self.last_sample: CycleSample | None = None
        self.ready_seen = 0
        env.clock_reset.on_reset(self._note_reset)

    def _note_reset(self, asserted: bool) -> None:
        if asserted:
            self.resets.append(self.env.cycle)

    # ---- stimulus -----------------------------------------------------------

    def _drive_codes(self, t: int, codes: list[int]) -> bool:
        env = self.env
        rails = env.regulator.rails
        vids = [float(rails[c].vid) for c in range(CLUSTERS)]
        dividers = [env.clock_generator.applied[c] for c in range(CLUSTERS)]
        if self.temperature_hook is not None:
            self.temperature_hook(t, self.margin)
        if self.plant is not None:
            skip = as_int(env.dut.skip_ratio_o)
            throttle = as_int(env.dut.throttle_o)
            wanted = self.hint_history[0]
            for c in range(CLUSTERS):
                slots = 0.0
                for core in range(CORES_PER_CLUSTER * c, CORES_PER_CLUSTER * (c + 1)):
                    slots += let_through(wanted[core], (max(throttle, 0) >> (3 * core)) & 7,
                                         (max(skip, 0) >> (4 * c)) & 0xF)
                self.margin.droop_mv[c] = self.plant.step(c, self.plant.current(slots))
            if env.hints is not None:
                self.hint_history.append(list(env.hints.hints))
        self.margin.drive(t, codes, vids, dividers)
        for monitor, code in self.forced.items():
            codes[monitor] = code
        return True

    # ---- port side ----------------------------------------------------------

    def _collect_apb(self) -> None:
        t = self.env.cycle
        self.vtr_samples[t] = CycleSample(self.env, self.probe)
        history = self.env.apb.history
        while self.vtr_seen < len(history):
            done = history[self.vtr_seen]
            self.vtr_seen += 1
            while self.resets and self.resets[0] <= done.cycle:
                self.resets.pop(0)
                self.registers.reset()
            self._vtr_access(done)
        super()._collect_apb()

    def _vtr_access(self, done) -> None:
        reg = model.BY_OFFSET.get(done.address & ~0x3) if done.address >= 0 else None
        if reg is None:
            return
        trimming = reg.name.startswith("VTR_")
        if not done.write:
            if trimming:
                self.vtr_reads[done.sample].append((reg.name, done.rdata, done.error))
            return
        setup = self.vtr_samples.get(done.capture)
        if setup is not None:
            self.registers.untrimmed = [seq.untrimmed for seq in setup.seq]
        reason = self.registers.write_error(done.address, done.strobe, done.wdata)
        predicted = self.registers.write(done.address, done.wdata, done.strobe)
        if trimming and done.error != predicted.error:
            self.fail(f"cycle {done.cycle}: write {reg.name} = 0x{done.wdata & MASK32:08X} PSLVERR {int(done.error)}, "
                      f"expected {int(predicted.error)} ({reason})")
        if not trimming or done.error:
            return
        if reg.name == "VTR_CLEAR":
            self.vtr_clears[done.cycle] |= done.wdata & 0xFF
        elif reg.access == model.RW:
            self.vtr_changes[done.cycle + 1].append((reg.name, done.wdata))

    # ---- model side ---------------------------------------------------------

    def reset_hook(self, u: int) -> None:
        self.trim.reset()
        self.memory.reset()
        self.vtr_samples.pop(u, None)
        self.vtr_changes.pop(u, None)
        self.vtr_clears.pop(u, None)
        for name, _, _ in self.vtr_reads.pop(u, []):
            self.fail(f"cycle {u}: read {name} set up in reset")
        self.previous = [None] * CLUSTERS
        self.open_backoffs.clear()

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        sample = self.vtr_samples.pop(u, None)
        if sample is None:
            self.fail(f"cycle {u}: no sample of the trim unit")
            return
        for name, data in self.vtr_changes.pop(u, []):
            self.trim.set_register(name, data)
        m = self.model
        monitor = m.monitor
        busy = m.response.busy
        strobe = bool(sample.port_strobe == 1)
        decisions = self.trim.evaluate(strobe, monitor.cluster_live, monitor.warning_flags, monitor.emergency_flags,
                                       busy, sample.seq)

        if not sample.valid:
            self.fail(f"cycle {u}: trim unit ports unknown {[k for k, v in sample.unit.items() if v < 0]}")
        self._compare_inputs(u, sample, strobe, busy)
        self._check_memory(u, sample)
        for c in range(CLUSTERS):
            if sample.commands[c] != decisions[c].command:
                self.command_mismatches += 1
                self.fail(f"cycle {u}: cluster {c} cmd_o {vtr.COMMAND_NAMES[sample.commands[c]] if sample.commands[c] >= 0 else f'{-sample.commands[c]:04b}'}, "
                          f"expected {vtr.COMMAND_NAMES[decisions[c].command]} ({decisions[c].reason}, window minimum "
                          f"{decisions[c].minimum}, strobes {self.trim.clusters[c].strobes}, t {sample.seq[c].trim}, "
                          f"settled {int(sample.seq[c].settled)}, hold-off {self.trim.clusters[c].holdoff})")
        self._check_reads(u, sample)
        self._check_sequencer(u, sample, decisions)
        self._record(u, sample, decisions, monitor)
        for c in range(CLUSTERS):
            if not self.model_busy[c] or self.model_busy[c][-1][1] != busy[c]:
                self.model_busy[c].append((u, busy[c]))
        self.trim.step(strobe, monitor.cluster_live, monitor.warning_flags, monitor.emergency_flags, busy,
                       sample.seq, self.vtr_clears.pop(u, 0))
        self.last_sample = sample

    def _compare_inputs(self, u: int, sample: CycleSample, strobe: bool, busy: list[bool]) -> None:
        """The unit's inputs against the model of the units that drive them."""
        monitor = self.model.monitor
        unit = sample.unit
        seen = {
            "strobe_i": unit["strobe_i"],
            "cluster_min_i": [(unit["cluster_min_i"] >> (8 * c)) & 0xFF for c in range(CLUSTERS)],
            "warning_i": unit["warning_i"],
            "emergency_i": unit["emergency_i"],
            "droop_busy_i": unit["droop_busy_i"],
        }
        expected = {
            "strobe_i": int(strobe),
            "cluster_min_i": list(monitor.cluster_live),
            "warning_i": sum(1 << index for index, flag in enumerate(monitor.warning_flags) if flag),
            "emergency_i": sum(1 << index for index, flag in enumerate(monitor.emergency_flags) if flag),
            "droop_busy_i": sum(1 << c for c, flag in enumerate(busy) if flag),
        }
        for name in seen:
            if seen[name] != expected[name]:
                self.input_mismatches += 1
                if self.input_mismatches <= 10:
                    self.fail(f"cycle {u}: pmc_vtr {name} {seen[name]}, the driving units' model gives {expected[name]}")

    def _check_reads(self, u: int, sample: CycleSample) -> None:
        for name, rdata, error in self.vtr_reads.pop(u, []):
            predicted = self.registers.read(model.BY_NAME[name].offset)
            if error != predicted.error:
                self.fail(f"cycle {u}: read {name} PSLVERR {int(error)}, expected {int(predicted.error)}")
                continue
            kind, _, rest = name.partition("[")
            if kind == "VTR_STATUS":
                c = int(rest[:-1])
                expected = vtr.status_word(sample.seq[c].trim, sample.seq[c].implied,
                                           self.memory.memory(c, sample.goal[c]))
            elif kind in ("VTR_LOWERED", "VTR_RAISED", "VTR_BACKOFFS"):
                expected = self.trim.read(name)
            else:
                expected = predicted.data
            self.reads_checked += 1
            if rdata != expected:
                self.fail(f"cycle {u}: read {name} 0x{rdata & MASK32:08X}, expected 0x{expected:08X}")

    def _check_memory(self, u: int, sample: CycleSample) -> None:
        """Trim memory at the end of the cycle before, then the goal entry's memory and deeper of this cycle.

        A timeout bit that is set in this cycle fired in the cycle before, so
        the forget of that cycle reads both. The check of a commit and the
        cycle in which it starts waiting for its flip are not seen at the
        ports, so while commit_i is high a memory that reads 0 is taken as
        the commit's forget, and every memory must be 0 once it is done.
        """
        for c in range(CLUSTERS):
            seq = sample.seq[c]
            goal = sample.goal[c]
            previous = self.previous[c]
            if previous is not None and previous["cycle"] == u - 1:
                timeout = any(previous["timeouts"]) or any(sample.timeouts[c])
                forget = vtr.forgets(previous["enable"], previous["command"], previous["known"], False, timeout)
                action = self.memory.step(c, previous["goal"], previous["settled"], previous["trim"], seq.trim,
                                          forget)
                if action not in ("zero", "kept", "frozen", "climbing"):
                    self.memory_actions[c].append((u - 1, action, previous["goal"]))
                if (previous["commit"] or sample.commits[c]) and seq.memory == 0 and self.memory.memory(c, goal):
                    self.memory.forget(c)
                    self.memory_actions[c].append((u - 1, "commit", goal))
            # a done commit has passed its check and waited for its flip
            if sample.commit_done[c] and any(self.memory.values[c]):
                self.memory.forget(c)
                self.memory_actions[c].append((u, "commit_done", goal))
            expected = self.memory.memory(c, goal)
            deeper = expected > seq.trim
            self.memory_checks += 1
            if seq.memory != expected or seq.deeper != deeper:
                self.memory_mismatches += 1
                if self.memory_mismatches <= 20:
                    self.fail(f"cycle {u}: cluster {c} seq_i memory {seq.memory} deeper {int(seq.deeper)} at entry "
                              f"{goal} with t {seq.trim}, the model gives memory {expected} deeper {int(deeper)} "
                              f"(settled {int(seq.settled)}, memory of every entry {self.memory.values[c]})")
            if seq.memory > self.trim.settings[c].limit:
                self.fail(f"cycle {u}: cluster {c} memory {seq.memory} above L {self.trim.settings[c].limit}")
            if not self.memories[c] or self.memories[c][-1][1:] != (goal, seq.memory):
                self.memories[c].append((u, goal, seq.memory))
            if not self.settled_cycles[c] or self.settled_cycles[c][-1][1] != seq.settled:
                self.settled_cycles[c].append((u, seq.settled))

    def _check_sequencer(self, u: int, sample: CycleSample, decisions: list) -> None:
        """t of this cycle from the command and state of the cycle before, and the settled point."""
        for c in range(CLUSTERS):
            seq = sample.seq[c]
            rows = TABLES[c]
            goal = sample.goal[c]
            if seq.trim > self.trim.settings[c].limit:
                self.fail(f"cycle {u}: cluster {c} t = {seq.trim} above L {self.trim.settings[c].limit}")
            previous = self.previous[c]
            if previous is not None and previous["cycle"] == u - 1 and previous["valid"]:
                changed = previous["goal"] != goal
                divider_timeout = previous["timeouts"][1] or sample.timeouts[c][1]
                arguments = dict(command=previous["command"], trim=previous["trim"], settled=previous["settled"],
                                 limit=previous["limit"], table_vid=rows[goal].vid, vid_high=previous["vid_high"],
                                 backoff=previous["backoff"],
                                 forced_zero=not previous["enable"] or not previous["known"] or divider_timeout)
                if changed:
                    arguments.update(old_entry=previous["goal"], new_entry=goal, old_vid=rows[previous["goal"]].vid)
                expected = vtr.sequencer_trim(**arguments)
                # a goal row whose divider is above div_high also forces 0 (rule 1), and so does a checked commit
                faster_pending = rows[goal].divider > previous["divider"]
                committing = previous["commit"] or sample.commits[c]
                self.trim_checks += 1
                if seq.trim != expected and not ((faster_pending or committing) and seq.trim == 0):
                    self.seq_mismatches += 1
                    self.fail(f"cycle {u}: cluster {c} t = {seq.trim}, expected {expected} after "
                              f"{vtr.COMMAND_NAMES[previous['command']]} with t {previous['trim']}, settled "
                              f"{int(previous['settled'])}, L {previous['limit']}, goal {previous['goal']} -> {goal} "
                              f"(VID_e {rows[goal].vid}), vid_high {previous['vid_high']}, B {previous['backoff']}, "
                              f"known {int(previous['known'])}, enable {int(previous['enable'])}")

            # a settled domain sits on its wanted point
            if seq.settled:
                wanted = vtr.wanted_vid(rows[goal].vid, seq.trim)
                if sample.levels[c] != wanted or sample.ramping[c]:
                    self.fail(f"cycle {u}: cluster {c} settled with t {seq.trim} at entry {goal}, rail at "
                              f"{sample.levels[c]} (ramping {sample.ramping[c]}), wanted VID {wanted}")
                if sample.dividers[c] != rows[goal].divider:
                    self.fail(f"cycle {u}: cluster {c} settled at entry {goal} with divider {sample.dividers[c]}, "
                              f"expected {rows[goal].divider}")
                if sample.vid_low[c] != wanted or sample.vid_high[c] != wanted:
                    self.fail(f"cycle {u}: cluster {c} settled with range {sample.vid_low[c]} to "
                              f"{sample.vid_high[c]}, wanted VID {wanted}")
                if not self.trim.settings[c].enable:
                    self.fail(f"cycle {u}: cluster {c} settled with trimming disabled")
            settings = self.trim.settings[c]
            self.previous[c] = {"cycle": u, "valid": self.committed[c], "command": decisions[c].command,
                                "trim": seq.trim, "settled": seq.settled, "goal": goal, "known": sample.known[c],
                                "vid_high": sample.vid_high[c], "limit": settings.limit,
                                "backoff": settings.backoff, "enable": settings.enable,
                                "divider": sample.dividers[c], "timeouts": sample.timeouts[c],
                                "commit": sample.commits[c]}

    def _record(self, u: int, sample: CycleSample, decisions: list, monitor) -> None:
        for c in range(CLUSTERS):
            decision = decisions[c]
            trim = sample.seq[c].trim
            if not self.trims[c] or self.trims[c][-1][1] != trim:
                self.trims[c].append((u, trim))
            if decision.command != vtr.KEEP and decision.reason != "disabled":
                self.decisions[c].append((u, decision.command, decision.reason))
                self.last_command_cycle[c] = u
            if decision.window_end:
                self.window_ends[c].append((u, decision.minimum, decision.command))
                self.window_reasons[c].append((u, decision.reason))
            if self.trim.cluster_flag(monitor.warning_flags, c):
                self.warning_cycles[c] += 1
            if self.trim.cluster_flag(monitor.emergency_flags, c):
                self.emergency_cycles[c] += 1
            if sample.seq[c].backoff_ack:
                self.backoff_acks[c].append(u)
            if decision.reason == "warning_edge":
                self._open_backoff(u, c, sample)
        if sample.req_valid == 1:
            previous = self.last_sample
            new = previous is None or previous.req_valid != 1 or previous.req_ready == 1 \
                or (previous.req_rail, previous.req_vid) != (sample.req_rail, sample.req_vid)
            if new:
                self.requests.append((u, sample.req_rail, sample.req_vid))
        self._advance_backoffs(u, sample)

    # ---- back-off latency ---------------------------------------------------

    def _open_backoff(self, w: int, c: int, sample: CycleSample) -> None:
        # a newer edge of the same cluster replaces a raise still on its way
        self.superseded += sum(1 for case in self.open_backoffs if case["cluster"] == c)
        self.open_backoffs = [case for case in self.open_backoffs if case["cluster"] != c]
        self.open_backoffs.append({"cycle": w, "cluster": c, "phase": self._phase(c, sample),
                                   "own_on_channel": sample.req_valid == 1 and sample.req_rail == c,
                                   "trim": sample.seq[c].trim, "vid_high": sample.vid_high[c],
                                   "goal": sample.goal[c], "target": None, "other_cycles": 0, "own_accepted": None,
                                   "register_free": True, "loaded_other": False, "ahead": []})

    def _phase(self, c: int, sample: CycleSample) -> str:
        if sample.req_valid == 1 and sample.req_rail == c:
            return "raised"
        if sample.ramping[c]:
            return "accepted"
        if not sample.seq[c].settled:
            return "waiting"
        return "settled"

    def _advance_backoffs(self, u: int, sample: CycleSample) -> None:
        """Latency of each back-off to its request on the channel, and the channel conditions it met.

        A back-off in cycle w puts its request on the channel in cycle w+3
        when the channel is free: no request of the domain on the channel in
        w, the channel register empty or accepted in w+2, and no other
        domain's request loaded ahead of it. Every cycle in which the channel
        holds another domain's request, and the acceptance of a request of the
        domain that goes first, extend the bound.
        """
        previous = self.last_sample
        still = []
        for case in self.open_backoffs:
            c, w = case["cluster"], case["cycle"]
            if u == w + 1:
                target = vtr.wanted_vid(TABLES[c][case["goal"]].vid, sample.seq[c].trim)
                if target <= case["vid_high"]:
                    # the rail is already at or above the back-off point, so no raise is due
                    continue
                case["target"] = target
            if u > w:
                on_channel = sample.req_valid == 1
                mine = on_channel and sample.req_rail == c and sample.req_vid == case["target"]
                if mine:
                    case["latency"] = u - w
                    case["free"] = (not case["own_on_channel"] and case["register_free"] and not case["loaded_other"]
                                    and case["own_accepted"] is None)
                    own = 0 if case["own_accepted"] is None else max(0, case["own_accepted"] - w)
                    case["bound"] = BACKOFF_FREE_CYCLES + case["other_cycles"] + own
                    self.latency_cases.append(case)
                    if case["latency"] > case["bound"]:
                        self.fail(f"cycle {u}: back-off of cluster {c} in cycle {w} reached the channel after "
                                  f"{case['latency']} cycles, bound {case['bound']} ({case})")
                    # queued from w+2, or two cycles after a request of the domain that went first was accepted
                    queued = w + 2 if case["own_accepted"] is None else case["own_accepted"] + 2
                    for cycle, rail, vid, decrease in case["ahead"]:
                        if decrease and cycle > queued:
                            self.fail(f"cycle {cycle}: trim decrease of rail {rail} to VID {vid} went on the "
                                      f"channel ahead of the back-off raise of cluster {c} queued from cycle "
                                      f"{queued} (warning edge in cycle {w})")
                    continue
                accepted = on_channel and sample.req_ready == 1
                if on_channel and sample.req_rail == c and accepted:
                    case["own_accepted"] = u
                if on_channel and sample.req_rail != c and u >= w + 2:
                    case["other_cycles"] += 1
                if u == w + 2 and on_channel and not accepted:
                    case["register_free"] = False
                new = on_channel and (previous is None or previous.req_valid != 1 or previous.req_ready == 1)
                if new and sample.req_rail != c and u >= w + 3:
                    if u == w + 3:
                        case["loaded_other"] = True
                    rail = sample.req_rail
                    decrease = rail < CLUSTERS and sample.seq[rail].trim > 0 and sample.req_vid < sample.vid_high[rail]
                    case["ahead"].append((u, rail, sample.req_vid, decrease))
                if u - w > 4 * INTERVAL:
                    self.fail(f"cycle {u}: back-off of cluster {c} from cycle {w} raised no request "
                              f"for VID {case['target']}")
                    continue
            still.append(case)
        self.open_backoffs = still

    # ---- results ------------------------------------------------------------

    def trim_now(self, cluster: int) -> int:
        return self.trims[cluster][-1][1] if self.trims[cluster] else 0

    def finish(self) -> None:
        LOG.info("trim checks: %d sequencer steps, %d command mismatches, %d input mismatches, %d t mismatches, "
                 "%d memory checks, %d memory mismatches; model %s", self.trim_checks, self.command_mismatches,
                 self.input_mismatches, self.seq_mismatches, self.memory_checks, self.memory_mismatches,
                 self.trim.counts)
        super().finish()


# =============================================================================
# Set-up helpers
# =============================================================================


async def bring_up(dut, settings: MarginSettings | None = None, plant: RailPlant | None = None,
                   regulator: RegulatorConfig | None = None, seed: int | None = None):
    config = TopConfig(regulator=regulator or RegulatorConfig(cycles_per_step=1, settle_cycles=4),
                       watchdog_cycles=400_000)
    if seed is not None:
        config.seed = seed
    env = TopEnv(dut, config)
    margin = MarginModel(TABLES, settings, config.seed)
    bench = VtrBench(env, margin, plant)
    await env.start()
    return env, bench


async def commit_tables(env: TopEnv, bench: VtrBench, clusters) -> None:
    for c in clusters:
        bench.committed[c] = True
        for entry, row in enumerate(TABLES[c]):
            word0, word1 = row.words()
            await write(env, regmap.PMC_PSTATE_W0(c, entry), word0)
            await write(env, regmap.PMC_PSTATE_W1(c, entry), word1)
        env.watchdog.kick()
    mask = sum(1 << c for c in clusters)
    await write(env, "PST_COMMIT", mask)
    for _ in range(4000):
        if (await read(env, "PST_DONE")) & mask == mask:
            return
        await env.cycles(20)
    raise AssertionError("P-state commits not done")


async def settle_entries(env: TopEnv, entries: dict[int, int], limit: int = 200_000) -> int:
    """Request the entries and wait until every named domain sits idle on its untrimmed point."""
    for c, entry in entries.items():
        await write(env, f"SEQ_REQUEST[{c}]", entry)
    start = env.cycle
    while env.cycle - start < limit:
        await env.cycles(32)
        env.watchdog.kick()
        for c, entry in entries.items():
            value = await read(env, regmap.PMC_SEQ_STATE(c))
            vid = TABLES[c][entry].vid
            if not (value & regmap.PMC_SEQ_STATE_KNOWN and not value & regmap.PMC_SEQ_STATE_BUSY
                    and value & 0x1F == entry and (value >> 16) & 0xFF == vid and (value >> 24) & 0xFF == vid):
                break
        else:
            return env.cycle
    raise AssertionError(f"domains {entries} did not settle within {limit} cycles")


async def prepare(env: TopEnv, bench: VtrBench, clusters, entry: int = ENTRY) -> int:
    """Thresholds, short intervals, tables, enable, and every named cluster settled on its entry."""
    await set_thresholds(env, [(WARNING_CODE, EMERGENCY_CODE)] * CLUSTERS)
    await write(env, "PWE_INTERVAL", INTERVAL)
    await commit_tables(env, bench, clusters)
    await write(env, "CTRL", regmap.PMC_CTRL_ENABLE)
    return await settle_entries(env, {c: entry for c in clusters})


async def enable_trim(env: TopEnv, clusters, limit: int = LIMIT, lower: int = LOWER_TARGET,
                      upper: int = UPPER_TARGET, window: int = WINDOW_K, backoff: int = BACKOFF_B,
                      holdoff: int = HOLDOFF_H) -> int:
    for c in clusters:
        await write(env, f"VTR_LIMIT[{c}]", limit)
        await write(env, f"VTR_TARGET[{c}]", vtr.target_word(lower, upper))
        await write(env, f"VTR_WINDOW[{c}]", vtr.window_word(window, backoff, holdoff))
    cycle = env.cycle
    for c in clusters:
        await write(env, f"VTR_CTRL[{c}]", 1)
    return cycle


async def run_windows(env: TopEnv, windows: int, window: int = WINDOW_K) -> None:
    for _ in range(windows):
        await env.cycles(window * INTERVAL)
        env.watchdog.kick()


def counted_windows(bench: VtrBench, c: int, since: int) -> tuple[int, int | None]:
    """Counted windows of a cluster since a cycle, and the number of the last one that moved t."""
    ends = [end for end in bench.window_ends[c] if end[0] >= since]
    last = None
    for index, (_, _, command) in enumerate(ends, start=1):
        if command in (vtr.LOWER, vtr.RAISE):
            last = index
    return len(ends), last


async def read_trims(env: TopEnv, bench: VtrBench, clusters) -> dict[int, int]:
    """VTR_STATUS.TRIM of each cluster over APB; the bench checks the read against seq_i."""
    result = {}
    for c in clusters:
        result[c] = (await read(env, f"VTR_STATUS[{c}]")) & 0x1F
    await bench.settle()
    return result


def check_converged(bench: VtrBench, clusters, predicted: dict[int, int], trims: dict[int, int], since: int,
                    start: dict[int, int], window: int, label: str, extra: int = 0) -> list[str]:
    """Every cluster within one step of its prediction, its last move inside the window bound.

    extra counts windows that may end between since and the start of the
    convergence, such as one still at the old entry before a transition.
    """
    problems = []
    for c in clusters:
        steps = abs(predicted[c] - start[c])
        bound, cycles = window_bound(steps, window, extra)
        total, last = counted_windows(bench, c, since)
        moved = [cycle for cycle, _ in bench.trims[c] if cycle >= since]
        elapsed = (moved[-1] - since) if moved else 0
        marks = "".join("klrbc"[command] for cycle, _, command in bench.window_ends[c] if cycle >= since)
        LOG.info("cluster %d window ends since cycle %d: %s, minima %s", c, since, marks,
                 [minimum for cycle, minimum, _ in bench.window_ends[c] if cycle >= since][:8])
        figure_line(f"vtr convergence: {label} cluster {c} t {trims[c]} predicted {predicted[c]} from {start[c]}, "
                    f"last move in counted window {last or 0} of bound {bound}, {elapsed} cycles of bound {cycles}")
        if abs(trims[c] - predicted[c]) > 1:
            problems.append(f"cluster {c} rests at t {trims[c]}, the margin model predicts {predicted[c]}")
        if last is not None and last > bound:
            problems.append(f"cluster {c} last moved in counted window {last}, bound {bound}")
        if elapsed > cycles:
            problems.append(f"cluster {c} last moved {elapsed} cycles after the start, bound {cycles}")
    return problems


async def finish(env: TopEnv, bench: VtrBench, problems: list[str] | None = None) -> None:
    await bench.settle()
    env.finish()
    for problem in problems or []:
        bench.fail(problem)
    bench.finish()


# =============================================================================
# 1. Convergence
# =============================================================================


@cocotb.test()
async def converge_from_reset_and_trimmed(dut):
    """Every cluster converges to the margin model's trim within one step, from reset and from a trimmed start.

    The clusters' process spread covers the full trim range at 100 degC, so
    the predicted trims run from 6 to the limit. After reset t is 0, and
    each cluster must reach its prediction within one step, its last move
    falling inside the bound of window_bound() in counted windows and in
    cycles. Then every cluster is sent to the slower entry 16: the slower
    transition keeps the rail (the new t is t - 12, at least 0), and from
    that trimmed start each cluster converges again to the prediction at
    entry 16. Every command, every step of t and every settled point is
    checked against the model in every cycle.
    """
    env, bench = await bring_up(dut)
    clusters = list(range(CLUSTERS))
    await prepare(env, bench, clusters)
    start = await enable_trim(env, clusters)
    predicted = {c: bench.margin.predicted_trim(c, ENTRY, LIMIT) for c in clusters}
    LOG.info("predicted trims at entry %d: %s", ENTRY, predicted)
    most = max(window_bound(predicted[c], WINDOW_K)[0] for c in clusters)
    await run_windows(env, most + 2)
    trims = await read_trims(env, bench, clusters)
    problems = check_converged(bench, clusters, predicted, trims, start, {c: 0 for c in clusters}, WINDOW_K,
                               "from reset")

    # trimmed start at the slower entry
    before = {c: bench.trim_now(c) for c in clusters}
    for c in clusters:
        await write(env, f"SEQ_REQUEST[{c}]", SLOWER_ENTRY)
    since = env.cycle
    drop = TABLES[0][ENTRY].vid - TABLES[0][SLOWER_ENTRY].vid
    start_trims = {c: max(0, before[c] - drop) for c in clusters}
    predicted = {c: bench.margin.predicted_trim(c, SLOWER_ENTRY, LIMIT) for c in clusters}
    LOG.info("predicted trims at entry %d: %s from %s", SLOWER_ENTRY, predicted, start_trims)
    most = max(window_bound(abs(predicted[c] - start_trims[c]), WINDOW_K, 1)[0] for c in clusters)
    await run_windows(env, most + 3)
    trims = await read_trims(env, bench, clusters)
    problems += check_converged(bench, clusters, predicted, trims, since, start_trims, WINDOW_K, "trimmed start",
                                extra=1)
    for c in clusters:
        first_window = next((end[0] for end in bench.window_ends[c] if end[0] >= since), env.cycle)
        raised = [(cycle, rail, vid) for cycle, rail, vid in bench.requests
                  if since <= cycle < first_window and rail == c and vid > TABLES[c][ENTRY].vid - before[c]]
        if raised:
            problems.append(f"cluster {c}: the slower transition raised the rail above {TABLES[c][ENTRY].vid - before[c]}: "
                            f"{raised[:3]}")
    await finish(env, bench, problems)


# =============================================================================
# 2. Temperature rise
# =============================================================================


@cocotb.test()
async def temperature_rise_backs_off(dut):
    """A rise from 60 to 100 degC removes five steps of margin and the trim backs off with no emergency.

    Every cluster converges at 60 degC, then the temperature climbs by 4 degC
    per window. The loop must take t back to the prediction at 100 degC
    within one step (by raises or back-offs), no monitor may reach the
    emergency threshold and the droop response must stay idle, and every
    cycle is checked against the model.
    """
    settings = MarginSettings(temperature=[COOL_C] * CLUSTERS)
    env, bench = await bring_up(dut, settings)
    clusters = list(range(CLUSTERS))
    await prepare(env, bench, clusters)
    window = 1
    start = await enable_trim(env, clusters, window=window)
    cool = {c: bench.margin.predicted_trim(c, ENTRY, LIMIT) for c in clusters}
    await run_windows(env, max(window_bound(cool[c], window)[0] for c in clusters) + 2, window)
    trims = await read_trims(env, bench, clusters)
    problems = check_converged(bench, clusters, cool, trims, start, {c: 0 for c in clusters}, window, "60 degC")
    emergencies_before = list(bench.emergency_cycles)

    # warm up by 4 degC per window
    since = env.cycle
    ramp_cycles = 10 * window * INTERVAL

    def warm(t: int, margin: MarginModel) -> None:
        progress = min(1.0, max(0.0, (t - since) / ramp_cycles))
        margin.settings.temperature = [COOL_C + (HOT_C - COOL_C) * progress] * CLUSTERS

    bench.temperature_hook = warm
    await env.cycles(ramp_cycles)
    hot = {c: bench.margin.predicted_trim(c, ENTRY, LIMIT, temperature=HOT_C) for c in clusters}
    await run_windows(env, 6, window)
    trims = await read_trims(env, bench, clusters)
    for c in clusters:
        raised = sum(1 for cycle, command, _ in bench.decisions[c] if cycle >= since and command == vtr.RAISE)
        backoffs = sum(1 for cycle, command, _ in bench.decisions[c] if cycle >= since and command == vtr.BACKOFF)
        above = bench.margin.trim_from_above(c, ENTRY, cool[c], temperature=HOT_C)
        figure_line(f"vtr temperature: cluster {c} t {cool[c]} at 60 degC to {trims[c]} at 100 degC, predicted "
                    f"{hot[c]} (from above {above}), {raised} raises, {backoffs} back-offs, "
                    f"{bench.emergency_cycles[c] - emergencies_before[c]} emergency cycles")
        if abs(trims[c] - hot[c]) > 1:
            problems.append(f"cluster {c} rests at t {trims[c]} at 100 degC, predicted {hot[c]}")
        if cool[c] - hot[c] > 1 and raised + backoffs == 0:
            problems.append(f"cluster {c} lost margin but t never backed off")
    if bench.emergency_cycles != emergencies_before or any(bench.emergency_cycles):
        problems.append(f"emergency cycles per cluster {bench.emergency_cycles}")
    if any(c.state != 0 for c in bench.model.response.clusters) or bench.model.response.counts["entry"]:
        problems.append(f"droop response left idle: {bench.model.response.counts}")
    await finish(env, bench, problems)


# =============================================================================
# 3. Persisting warning
# =============================================================================


@cocotb.test()
async def persisting_warning_walks_to_table(dut):
    """A monitor stuck below the warning threshold walks the rail back to its table VID.

    Cluster 4 converges near t = 24. One of its monitors is then held at
    code 80, below the warning code and above the emergency code. The first
    back-off comes from the warning edge and every further one from an
    acknowledged back-off raise, so the back-offs must number one more than
    the back-off acknowledges while t was above zero. Each back-off raise
    must be for VID_e - max(0, VID_e - R - B), no request may lower the rail
    during the walk, and the walk must end with t = 0 and the rail at the
    table VID. VTR_BACKOFFS must read the model's count.
    """
    cluster = 4
    env, bench = await bring_up(dut)
    await prepare(env, bench, [cluster])
    window = 1
    start = await enable_trim(env, [cluster], window=window, holdoff=4)
    predicted = bench.margin.predicted_trim(cluster, ENTRY, LIMIT)
    await run_windows(env, window_bound(predicted, window)[0] + 2, window)
    trims = await read_trims(env, bench, [cluster])
    problems = check_converged(bench, [cluster], {cluster: predicted}, trims, start, {cluster: 0}, window,
                               "before the warning")

    trim_before = bench.trim_now(cluster)
    since = env.cycle
    bench.forced[MONITORS_PER_CLUSTER * cluster + 5] = WARNING_HELD
    vid_e = TABLES[cluster][ENTRY].vid
    for _ in range(400):
        await env.cycles(64)
        if bench.trim_now(cluster) == 0 and bench.last_sample is not None \
                and bench.last_sample.seq[cluster].settled:
            break
    else:
        problems.append(f"the warning walk did not reach t = 0 (t {bench.trim_now(cluster)})")
    await env.cycles(4 * INTERVAL)
    backoffs = [cycle for cycle, command, _ in bench.decisions[cluster] if cycle >= since and command == vtr.BACKOFF]
    acks = [cycle for cycle in bench.backoff_acks[cluster] if cycle >= since]
    requests = [(cycle, vid) for cycle, rail, vid in bench.requests if cycle >= since and rail == cluster]
    count = await read(env, f"VTR_BACKOFFS[{cluster}]")
    await bench.settle()
    steps = [trim for cycle, trim in bench.trims[cluster] if cycle >= since]
    figure_line(f"vtr warning walk: cluster {cluster} t {trim_before} to {bench.trim_now(cluster)} in "
                f"{len(backoffs)} back-offs (B {BACKOFF_B}), {len(acks)} back-off acknowledges, requests "
                f"{[vid for _, vid in requests]}, VTR_BACKOFFS {count}")
    expected_walk = []
    high = vid_e - trim_before
    trim = trim_before
    while trim > 0:
        trim = vtr.backoff_trim(vid_e, high, BACKOFF_B)
        high = vid_e - trim
        expected_walk.append(vid_e - trim)
    # the acknowledge of the last raise brings one more back-off, which finds t at 0
    if [vid for _, vid in requests] != expected_walk:
        problems.append(f"back-off raises {[vid for _, vid in requests]}, expected {expected_walk}")
    if len(backoffs) != len(expected_walk) + 1 or len(acks) != len(expected_walk):
        problems.append(f"{len(backoffs)} back-offs and {len(acks)} back-off acknowledges for a walk of "
                        f"{len(expected_walk)} raises")
    for index, cycle in enumerate(backoffs[1:]):
        if index >= len(acks) or acks[index] != cycle:
            problems.append(f"back-off at cycle {cycle} does not follow a back-off acknowledge ({acks})")
            break
    for index in range(1, len(requests)):
        if not any(requests[index - 1][0] < a < requests[index][0] for a in acks):
            problems.append(f"back-off raise at cycle {requests[index][0]} was issued before the raise at cycle "
                            f"{requests[index - 1][0]} was acknowledged")
    if any(later > earlier for earlier, later in zip(steps, steps[1:])):
        problems.append(f"t rose during the walk: {steps}")
    if bench.last_sample is not None and bench.last_sample.levels[cluster] != vid_e:
        problems.append(f"rail at {bench.last_sample.levels[cluster]} after the walk, table VID {vid_e}")
    if bench.emergency_cycles[cluster]:
        problems.append(f"{bench.emergency_cycles[cluster]} emergency cycles")
    await finish(env, bench, problems)


# =============================================================================
# 4. Idle-to-full step on a trimmed cluster
# =============================================================================


async def idle_to_full(env: TopEnv, bench: VtrBench, plant: RailPlant, cluster: int, prediction: bool) -> dict:
    """Converge the cluster, step its hints from 0 to 15 and return the figures of the 1,024 cycles after."""
    await prepare(env, bench, [cluster])
    window = 1
    start = await enable_trim(env, [cluster], window=window, holdoff=8)
    predicted = bench.margin.predicted_trim(cluster, ENTRY, LIMIT)
    await run_windows(env, window_bound(predicted, window)[0] + 2, window)
    trims = await read_trims(env, bench, [cluster])
    label = "on" if prediction else "off"
    problems = check_converged(bench, [cluster], {cluster: predicted}, trims, start, {cluster: 0}, window,
                               f"prediction {label}, before the step")
    if prediction:
        await write(env, f"DDT_CTRL[{cluster}]", 1)

    await env.cycles(300)
    await bench.settle()
    trim = bench.trim_now(cluster)
    plant.deepest_mv = [0.0] * CLUSTERS
    warning_before = bench.warning_cycles[cluster]
    emergency_before = bench.emergency_cycles[cluster]
    decisions_before = len(bench.decisions[cluster])
    await write(env, "CPM_MIN_CLEAR", 1)
    step = env.cycle + 2
    bench.schedule_hints(step, {core: 15 for core in range(CORES_PER_CLUSTER * cluster,
                                                             CORES_PER_CLUSTER * (cluster + 1))})
    await env.cycles(1024 + 8)
    await bench.settle()
    decisions = bench.decisions[cluster][decisions_before:]
    figures = {
        "trim": trim,
        "droop": plant.deepest_mv[cluster],
        "lowest": bench.model.monitor.cluster_lowest[cluster],
        "warnings": bench.warning_cycles[cluster] - warning_before,
        "emergencies": bench.emergency_cycles[cluster] - emergency_before,
        "backoffs": sum(1 for d in decisions if d[1] == vtr.BACKOFF),
        "clears": sum(1 for d in decisions if d[2] == "emergency"),
        "after": bench.trim_now(cluster),
        "problems": problems,
    }
    figure_line(f"vtr idle-to-full: prediction {label} cluster {cluster} t {trim} deepest droop "
                f"{figures['droop']:.1f} mV lowest code {figures['lowest']} warning cycles {figures['warnings']} "
                f"back-offs {figures['backoffs']} emergency cycles {figures['emergencies']} emergency clears "
                f"{figures['clears']} t after {figures['after']}")
    if trim < 1:
        problems.append(f"cluster {cluster} was not trimmed before the step (t {trim})")
    bench.schedule_hints(env.cycle + 2, {core: 0 for core in range(CORES_PER_CLUSTER * cluster,
                                                                   CORES_PER_CLUSTER * (cluster + 1))})
    await env.cycles(2000)
    return figures


@cocotb.test()
async def idle_to_full_steps(dut):
    """Idle-to-full step of cluster 3 at its converged trim on the rail plant, prediction off and then on.

    Reports for each the deepest droop, the lowest code, warning cycles,
    back-offs and emergency cycles. Skip ratios, throttles, trim commands
    and t are checked against the model in every cycle, and the run fails
    unless prediction lowers the deepest droop. The controller is reset
    between the two steps, so the second one converges again from t = 0.
    """
    cluster = 3
    plant = RailPlant()
    env, bench = await bring_up(dut, plant=plant)
    if env.hints is None:
        raise AssertionError("pmc_top has no issue_hint_i port")
    off = await idle_to_full(env, bench, plant, cluster, prediction=False)
    await env.clock_reset.reset()
    on = await idle_to_full(env, bench, plant, cluster, prediction=True)
    problems = off["problems"] + on["problems"]
    if on["droop"] >= off["droop"]:
        problems.append(f"prediction did not lower the deepest droop: {off['droop']:.1f} mV off, "
                        f"{on['droop']:.1f} mV on")
    await finish(env, bench, problems)


# =============================================================================
# 5. Back-off latency
# =============================================================================


@cocotb.test()
async def backoff_latency(dut):
    """Back-off latency from the registered warning flag to the raised request, over random cases.

    Every cluster is trimmed with a one-code band, so t alternates every
    window and trim moves keep the channel busy, and the regulator drops
    ready at random. Short warnings hit random clusters in every phase of a
    trim move. For each warning edge that calls for a raise, the latency is
    the number of cycles until vr_req_valid_o carries the back-off request,
    and the worst case is reported for a free and a busy channel. The
    pytest wrapper compares it with the bound of the specification.
    """
    seed = int(os.environ.get("PMC_SEED", "1"))
    regulator = RegulatorConfig(cycles_per_step=3, settle_cycles=6, ready_drop_probability=0.05)
    env, bench = await bring_up(dut, regulator=regulator)
    generator = random.Random(seed * 131 + 7)
    clusters = list(range(CLUSTERS))
    await prepare(env, bench, clusters)
    window = 1
    await enable_trim(env, clusters, window=window, holdoff=0)
    await run_windows(env, 34, window)

    # a one-code band just above the resting minimum makes t alternate
    for c in clusters:
        rest = bench.margin.predicted_trim(c, ENTRY, LIMIT)
        band = bench.margin.settled_minimum(c, ENTRY, rest) + 1
        if rest >= LIMIT:
            band = bench.margin.settled_minimum(c, ENTRY, LIMIT - 1) - 1
        await write(env, f"VTR_TARGET[{c}]", vtr.target_word(band, band))
    await run_windows(env, 4, window)

    cycles = int(os.environ.get("PMC_VTR_LATENCY_CYCLES", "80000"))
    end = env.cycle + cycles
    while env.cycle < end:
        await env.cycles(generator.randint(20, 260))
        c = generator.randrange(CLUSTERS)
        monitor = MONITORS_PER_CLUSTER * c + generator.randrange(MONITORS_PER_CLUSTER)
        bench.forced[monitor] = WARNING_HELD
        await env.cycles(generator.randint(1, 24))
        bench.forced.pop(monitor, None)
        env.watchdog.kick()
    bench.forced.clear()
    await env.cycles(4 * INTERVAL)
    await bench.settle()
    write_latency_lines(bench)
    await finish(env, bench)


def write_latency_lines(bench: VtrBench) -> None:
    for label, free in (("free", True), ("busy", False)):
        cases = [case for case in bench.latency_cases if case["free"] == free]
        phases = Counter(case["phase"] for case in cases)
        worst = max((case["latency"] for case in cases), default=-1)
        figure_line(f"vtr backoff latency: channel {label} worst {worst} cycles over {len(cases)} back-offs, "
                    f"bound {BACKOFF_FREE_CYCLES} on a free channel (phases {dict(sorted(phases.items()))})")
    busy = [case for case in bench.latency_cases if not case["free"]]
    if busy:
        case = max(busy, key=lambda item: item["latency"])
        figure_line(f"vtr backoff latency: busy worst case cluster {case['cluster']} cycle {case['cycle']} phase "
                    f"{case['phase']}, bound {case['bound']} from {case['other_cycles']} cycles of other requests "
                    f"and own acceptance {case['own_accepted']}, requests ahead {[item[:3] for item in case['ahead'][:4]]}; "
                    f"{bench.superseded} edges replaced by a newer one")


# =============================================================================
# 6. Estimated power with trimming off and on
# =============================================================================

POWER_CLUSTER = 2
COEFFICIENT = 0x0400
DELTA = 200


async def feed_records(env: TopEnv, cluster: int, stop: list[bool]) -> None:
    """At each interval broadcast every core of the cluster sends its record of the interval that ended."""
    cores = range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))
    while not stop[0]:
        await FallingEdge(env.dut.clk_i)
        if as_int(env.dut.interval_strobe_o) == 1:
            number = as_int(env.dut.interval_number_o)
            for core in cores:
                env.telemetry.send_nowait(core, number, [DELTA] * 16)


def expected_power(vsq: int) -> int:
    energy = COEFFICIENT * DELTA * 16 * CORES_PER_CLUSTER
    charged = interval_mean(2 * INTERVAL * vsq, quotient(INTERVAL))
    return domain_result(energy, charged, INTERVAL, reciprocal(INTERVAL), 0).power


async def read_power(env: TopEnv, domain: int) -> int:
    low = await read(env, regmap.PMC_PWE_POWER_LO(domain))
    high = await read(env, regmap.PMC_PWE_POWER_HI(domain))
    return (high << 32) | low


@cocotb.test()
async def power_trim_off_and_on(dut):
    """Estimated power of cluster 2 at entry 20 and a fixed activity, with trimming off and at its converged trim.

    The domain power is read from PWE_POWER over several settled intervals
    and must equal the model's estimate: the row's V squared untrimmed, and
    the constant table's V squared of VID_e - t trimmed. The two figures
    and their ratio are reported.
    """
    cluster = POWER_CLUSTER
    env, bench = await bring_up(dut)
    await prepare(env, bench, [cluster])
    for event in range(16):
        for core in range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1)):
            await write(env, regmap.PMC_COEF(core, event), COEFFICIENT)
    await write(env, "COEF_COMMIT", 1 << cluster)
    stop = [False]
    feeder = cocotb.start_soon(feed_records(env, cluster, stop))
    await env.cycles(8 * INTERVAL)
    problems = []
    results = {}

    async def measure(label: str, vid: int, vsq: int) -> None:
        expected = expected_power(vsq)
        seen = []
        for _ in range(3):
            await env.cycles(INTERVAL)
            seen.append(await read_power(env, cluster))
        results[label] = (vid, seen[-1], expected)
        if any(value != expected for value in seen):
            problems.append(f"trimming {label}: PWE_POWER[{cluster}] {seen}, expected {expected} at VID {vid} "
                            f"(V squared 0x{vsq:04X})")

    row = TABLES[cluster][ENTRY]
    await measure("off", row.vid, row.vsq)
    start = await enable_trim(env, [cluster], window=1)
    predicted = bench.margin.predicted_trim(cluster, ENTRY, LIMIT)
    await run_windows(env, window_bound(predicted, 1)[0] + 2, 1)
    trims = await read_trims(env, bench, [cluster])
    problems += check_converged(bench, [cluster], {cluster: predicted}, trims, start, {cluster: 0}, 1, "power")
    trim = bench.trim_now(cluster)
    last_move = bench.trims[cluster][-1][0]
    vid = vtr.wanted_vid(row.vid, trim)
    await env.cycles(4 * INTERVAL)
    await measure("on", vid, vtr.VSQ_TABLE[vid])
    await bench.settle()
    if bench.trims[cluster][-1][0] != last_move:
        problems.append("t moved while the trimmed power was measured")
    stop[0] = True
    await feeder
    off, on = results["off"], results["on"]
    figure_line(f"vtr power: cluster {cluster} entry {ENTRY} trimming off VID {off[0]} {off[1] / 2 ** 40:.4f} W "
                f"(model {off[2] / 2 ** 40:.4f} W), on t {trim} VID {on[0]} {on[1] / 2 ** 40:.4f} W "
                f"(model {on[2] / 2 ** 40:.4f} W), ratio {on[1] / off[1] if off[1] else math.nan:.4f}")
    await finish(env, bench, problems)
