# =============================================================================
# coverage.py : passive cover-point monitor of pmc_top
# =============================================================================

from __future__ import annotations

import itertools
import os
import re
from pathlib import Path

import cocotb
from cocotb.triggers import First, RisingEdge, ValueChange
from cocotb_coverage.coverage import CoverPoint, coverage_db

import common.regmap as regmap

from .apb import apb_timing, as_int

REGISTERS_RST = Path(__file__).resolve().parents[3] / "doc" / "spec" / "registers.rst"

INTERRUPTS = [
    "pst_done", "pst_refused", "pst_failed", "coef_done", "tbl_done", "tbl_refused",
    "tlm_error", "tlm_gap", "tlm_stale", "sensor_error", "vr_timeout", "vr_bad_ack",
    "div_timeout", "crit_trip", "hot_change", "droop", "alert", "floor_bind", "ldo_fault",
]
REASONS = ["none", "pl1", "pl2", "current", "thermal", "alert", "floor"]

# ---- Cover points ------------------------------------------------------------

POINTS = {
    "top.telemetry.outcome":  ["accepted", "duplicate", "late", "gap", "malformed", "stale"],
    "top.thermal.event":      ["record", "bad_index", "hot_set", "hot_change", "trip"],
    "top.limiter.reason":     REASONS,
    "top.limiter.flag":       ["floors_bind", "alert_active"],
    "top.alert.event":        ["asserted", "released"],
    "top.allocator.event":    ["publish", "drop"],
    "top.sequencer.event":    ["voltage_raise", "voltage_lower", "frequency_raise", "frequency_lower",
                               "commit", "ack_timeout", "ready_timeout", "div_timeout", "bad_ack"],
    "top.sequencer.raise":    ["held", "released", "request"],
    "top.droop.event":        ["warning", "emergency", "escalation", "release_step", "release_end",
                               "fallback"],
    "top.droop.throttle":     ["step", "step_blocked", "warning_in_release", "idle_from_throttle", "held"],
    "top.register.access":    ["read", "write", "table_wait", "lock"],
    "top.register.error":     ["unmapped_read", "unmapped_write", "read_only", "locked", "pending",
                               "strobe"],
    "top.commit.status":      ["pst_done", "pst_refused", "pst_failed", "coef_done", "tbl_done",
                               "tbl_refused"],
    "top.interrupt.status":   INTERRUPTS + ["irq"],
    "top.ddt.event":          ["raised", "hold_entry", "rehold", "expiry", "release_step", "release_end",
                               "count_saturated", "flat_quiet"],
    "top.ddt.merge":          ["event_with_droop", "droop_in_hold", "droop_in_release", "event_in_droop_hold",
                               "event_in_droop_release", "step_with_emergency", "write_in_release",
                               "clear_with_event"],
    "top.ddt.emergency":      ["step_blocked", "disable_held", "write_held", "skip_held_at_seven"],
    "top.ddt.register":       ["enable", "disable_in_hold", "disable_in_release", "write_in_hold",
                               "refused_window", "refused_rise", "locked", "clear_locked"],
    "top.ddt.reset":          ["mid_storm", "first_cycle_access", "first_cycle_hint"],
    "top.ddt.residency":      ["snapshot"],
    "top.vtr.warning":        ["waiting", "raised", "accepted", "acknowledged", "raise_pending", "persisting"],
    "top.vtr.window":         ["lower", "raise", "keep", "keep_at_upper", "keep_at_lower", "held_off", "hunting"],
    "top.vtr.restart":        ["transition", "commit", "emergency"],
    "top.vtr.transition":     ["slower_carry", "slower_lowered", "slower_slow_divider", "faster_untrimmed",
                               "first_after_reset"],
    "top.vtr.backoff":        ["ahead_of_decrease", "dropped_decrease"],
    "top.vtr.limit":          ["enabled", "disabled_trimmed", "disabled_untrimmed", "locked", "with_trim_request",
                               "at_untrimmed_edge"],
    "top.vtr.register":       ["refused_target", "refused_window", "clear_locked", "clear_with_count", "saturated"],
    "top.vtr.error":          ["backoff_timeout", "trim_timeout", "divider_timeout", "resumed"],
    "top.vtr.reset":          ["mid_trim", "first_cycle_access"],
    "top.vtr.memory":         ["faster_climb", "slower_climb", "up_down_up", "clear_in_climb", "stale_hot_busy",
                               "forget_backoff", "forget_emergency", "forget_commit", "forget_rail_timeout",
                               "forget_divider_timeout", "forget_disable", "forget_limit", "forget_reset",
                               "lowered_by_backoff", "lowered_by_emergency", "busy_at_return", "reset_mid_climb",
                               "first_cycle_access", "status_readback", "lowered_counts_steps"],
    "top.ldo.event":          ["emergency_regulating", "during_ramp", "during_transfer", "during_rail_move"],
    "top.ldo.fault":          ["bad_in_bypass", "bad_in_regulate", "bad_in_ramp", "cleared"],
    "top.ldo.limit":          ["enabled", "ramping", "bypass", "locked"],
    "top.ldo.hold":           ["faster_transition", "rail_timeout", "divider_timeout", "commit"],
    "top.ldo.reset":          ["mid_regulation", "first_cycle_access"],
    "top.ldo.transfer":       ["plain", "blocked_masked", "blocked_faulted", "blocked_mask_zero", "blocked_below"],
    "top.ldo.rail":           ["deep_cut", "lowest_entry"],
    "top.ldo.disabled":       ["busy_run", "boost_off"],
    "top.ldo.boost":          ["load_step", "from_below_255", "during_ramp", "warning_edge", "seq_hold", "transfer",
                               "rail_move", "emergency_wins", "bypass_entry", "hold_restart", "hold_zero",
                               "falling_hint", "disable_in_hold"],
    "top.ldo.boost_setting":  ["window_1", "window_2", "window_3", "window_4", "threshold_1", "threshold_15",
                               "below_threshold"],
    "top.ldo.boost_register": ["write_bypass", "write_regulate", "write_ramp", "refused_window",
                               "refused_threshold", "locked", "clear"],
}


def _make_point(name: str, bins: list[str]):
    @CoverPoint(name, xf=lambda value: value, bins=list(bins))
    def sample(value: str) -> None:
        pass
    return sample


SAMPLERS = {name: _make_point(name, bins) for name, bins in POINTS.items()}


def hit(point: str, value: str) -> None:
    if value not in POINTS[point]:
        raise ValueError(f"{value!r} is no bin of {point}")
    SAMPLERS[point](value)


def select(nominals: list[int], request: int, grant: int, previous: int, shift: int) -> int:
    """Selection rule of pmc_seq: the highest entry that fits, a raise also needing the margin."""
    threshold = grant - (grant >> shift) if shift else grant
    for entry in range(min(request, len(nominals) - 1), -1, -1):
        if nominals[entry] <= grant and (entry <= previous or entry == request or nominals[entry] <= threshold):
            return entry
    return 0


# ---- P-state selections from register traffic ------------------------------------


class SelectionMonitor:
    """Follows the selection inputs of every domain through APB completions.

    The nominal powers come from the PST word 0 writes and reads, and become
    the active table of a domain when a read of PST_DONE shows its commit done
    after a read of PST_COMMIT showed it answered. A read of SEQ_STATE[d] is
    judged against the last BUD_GRANT[d] read since the previous SEQ_STATE[d]
    read, and only when that grant read was set up at least GRANT_LEAD cycles
    earlier, the unit is enabled, the table is known and no commit of the
    domain is pending. A goal that differs from the rule applied to these
    inputs is not judged, because a pass between the reads can explain it.
    """

    GRANT_LEAD = 4

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        domains, entries = regmap.NUM_DOMAINS, regmap.NUM_PSTATES
        self.enabled = False
        self.shift = regmap.PMC_SEQ_HYSTERESIS_RESET
        self.requests = [0] * domains
        self.shadow: list[list[int | None]] = [[None] * entries for _ in range(domains)]
        self.active: list[list[int] | None] = [None] * domains
        self.pending: list[list[int | None] | None] = [None] * domains
        self.answered = [False] * domains
        self.goal = [0] * domains
        self.grant: list[tuple[int, int] | None] = [None] * domains
        self.held = [False] * domains

    def completion(self, completion, cycle: int) -> None:
        address, data = completion.address, completion.wdata if completion.write else completion.rdata
        base = regmap.PMC_PSTATE_W0(0, 0)
        offset = address - base
        if 0 <= offset < regmap.NUM_DOMAINS * 256 and offset % 8 == 0 and offset % 256 < 8 * regmap.NUM_PSTATES:
            self.shadow[offset // 256][offset % 256 // 8] = data >> 16 & 0xFFFF
            return
        if completion.write:
            self._write(address, data)
        else:
            self._read(address, data, cycle)

    def _write(self, address: int, data: int) -> None:
        if address == regmap.PMC_GLB_CTRL:
            self.enabled = bool(data & regmap.PMC_CTRL_ENABLE)
        elif address == regmap.PMC_SEQ_HYSTERESIS:
            self.shift = data & 0xF
        elif address == regmap.PMC_GLB_PST_COMMIT:
            for domain in range(regmap.NUM_DOMAINS):
                if data >> domain & 1:
                    self.pending[domain] = list(self.shadow[domain])
                    self.answered[domain] = False
        for domain in range(regmap.NUM_DOMAINS):
            if address == regmap.PMC_SEQ_REQUEST(domain):
                self.requests[domain] = data & 0x1F

    def _read(self, address: int, data: int, cycle: int) -> None:
        if address == regmap.PMC_GLB_PST_COMMIT:
            for domain in range(regmap.NUM_DOMAINS):
                if self.pending[domain] is not None and not data >> domain & 1:
                    self.answered[domain] = True
        elif address in (regmap.PMC_GLB_PST_DONE, regmap.PMC_GLB_PST_REFUSED, regmap.PMC_GLB_PST_FAILED):
            for domain in range(regmap.NUM_DOMAINS):
                if not (self.answered[domain] and data >> domain & 1):
                    continue
                table = self.pending[domain]
                if address == regmap.PMC_GLB_PST_DONE:
                    self.active[domain] = None if None in table else table
                self.pending[domain] = None
                self.answered[domain] = False
        for domain in range(regmap.NUM_DOMAINS):
            if address == regmap.PMC_SEQ_REQUEST(domain):
                self.requests[domain] = data & 0x1F
            elif address == regmap.PMC_BUD_GRANT(domain):
                self.grant[domain] = (cycle, data & 0xFFFF)
            elif address == regmap.PMC_SEQ_STATE(domain):
                self._goal(domain, data >> regmap.PMC_SEQ_STATE_TARGET_LSB & 0x1F, cycle)

    def _goal(self, domain: int, goal: int, cycle: int) -> None:
        previous, grant, table = self.goal[domain], self.grant[domain], self.active[domain]
        self.goal[domain] = goal
        self.grant[domain] = None
        if (grant is None or cycle - grant[0] < self.GRANT_LEAD or not self.enabled or table is None
                or self.pending[domain] is not None):
            return
        request, value = self.requests[domain], grant[1]
        if goal != select(table, request, value, previous, self.shift):
            return
        if goal < select(table, request, value, previous, 0):
            hit("top.sequencer.raise", "held")
            self.held[domain] = True
            return
        if goal > previous:
            if self.held[domain]:
                hit("top.sequencer.raise", "released")
            threshold = value - (value >> self.shift) if self.shift else value
            if goal == request and table[goal] > threshold:
                hit("top.sequencer.raise", "request")
        self.held[domain] = False


# ---- Register map from the specification --------------------------------------

_INDEX_COUNTS = {"d": 9, "c": 8, "k": 64, "r": 9, "i": 64, "m": 128, "s": 144}


def register_map(path: Path = REGISTERS_RST) -> dict[int, tuple[str, bool]]:
    """Return address -> (type, lock) for every mapped word of the register tables."""
    lines = path.read_text().splitlines()
    words: dict[int, tuple[str, bool]] = {}
    for number, line in enumerate(lines):
        match = re.match(r"^   \* - (0x[0-9A-F]+(?: \+ .+)?)$", line)
        if not match:
            continue
        cells = [lines[number + offset].strip().removeprefix("-").strip() for offset in (2, 3)]
        if cells[0] not in ("RW", "RO", "WO", "W1C", "W1S"):
            raise ValueError(f"{path.name}:{number + 1}: unparsed register type {cells[0]!r}")
        base, _, index = match.group(1).partition(" + ")
        expression = base + (" + " + re.sub(r"(\d)([a-z(])", r"\1*\2", index) if index else "")
        names = sorted(set(re.findall(r"\b[a-z]\b", expression)))
        ranges = [range(16 if "16*k" in expression else 32) if name == "e" else range(_INDEX_COUNTS[name])
                  for name in names]
        for values in itertools.product(*ranges):
            address = eval(expression, {"__builtins__": {}}, dict(zip(names, values)))
            words[address] = (cells[0], cells[1] == "yes")
    if len(words) < 1000:
        raise ValueError(f"{path.name}: only {len(words)} mapped words found")
    return words


# ---- Monitor --------------------------------------------------------------------


class CoverageMonitor:
    """Samples the cover points from the ports and from every APB completion.

    Register events count when a test's read shows them, so the monitor never
    drives the bus. Port events are taken on value changes only.
    """

    @classmethod
    def start(cls, env) -> CoverageMonitor | None:
        """Start a monitor when the run records coverage (PMC_COVER_FILE is set)."""
        return cls(env) if os.environ.get("PMC_COVER_FILE") else None

    def __init__(self, env) -> None:
        self.env = env
        self.dut = env.dut
        self.file = os.environ.get("PMC_COVER_FILE")
        self.words = register_map()
        self.apb_seen = 0
        self.locked = False
        self.resets: list[int] = []
        self.last_budget: int | None = None
        self.selection = SelectionMonitor()
        self.rail_vid: dict[int, int] = {}
        self.divider: dict[int, int] = {}
        self.skip_width = len(self.dut.skip_ratio_o) // regmap.NUM_CLUSTERS
        self.throttle_width = len(self.dut.throttle_o) // regmap.NUM_CORES
        self.divider_width = len(self.dut.div_value_o) // regmap.NUM_DOMAINS
        env.clock_reset.on_reset(self._on_reset)
        self.tasks = [cocotb.start_soon(task) for task in (
            self._watch_pins(), self._watch_droop(), self._watch_regulator(), self._watch_dividers())]

    # ---- Ports

    async def _watch_pins(self) -> None:
        try:
            previous = {"crit_trip_o": 0, "vr_alert_i": 0, "irq_o": 0}
            while True:
                await self._any_change(list(previous))
                for name in previous:
                    value = as_int(getattr(self.dut, name))
                    if value == 1 and previous[name] != 1:
                        hit(*{"crit_trip_o": ("top.thermal.event", "trip"),
                              "vr_alert_i": ("top.alert.event", "asserted"),
                              "irq_o": ("top.interrupt.status", "irq")}[name])
                    if name == "vr_alert_i" and value == 0 and previous[name] == 1:
                        hit("top.alert.event", "released")
                    previous[name] = value
        finally:
            self.export()

    async def _any_change(self, names: list[str]) -> None:
        await First(*(ValueChange(getattr(self.dut, name)) for name in names))

    async def _watch_droop(self) -> None:
        skips = [0] * regmap.NUM_CLUSTERS
        throttles = [0] * regmap.NUM_CORES
        while True:
            await self._any_change(["skip_ratio_o", "throttle_o"])
            skip_vector = as_int(self.dut.skip_ratio_o)
            throttle_vector = as_int(self.dut.throttle_o)
            if skip_vector < 0 or throttle_vector < 0:
                continue
            new_skips = [(skip_vector >> (self.skip_width * c)) & ((1 << self.skip_width) - 1)
                         for c in range(regmap.NUM_CLUSTERS)]
            new_throttles = [(throttle_vector >> (self.throttle_width * k)) & ((1 << self.throttle_width) - 1)
                             for k in range(regmap.NUM_CORES)]
            for cluster in range(regmap.NUM_CLUSTERS):
                old, new = skips[cluster], new_skips[cluster]
                cores = new_throttles[8 * cluster:8 * cluster + 8]
                # a cluster in hold or release gives every core the same throttle
                active = len(set(cores)) == 1 and cores[0] != 0
                if new > old:
                    hit("top.droop.event", "emergency" if old == 0 and active else
                        "escalation" if active else "fallback")
                elif new < old:
                    hit("top.droop.event", "release_step" if new else "release_end")
                if not active and any(t and not o for t, o in zip(cores, throttles[8 * cluster:8 * cluster + 8])):
                    hit("top.droop.event", "warning")
            skips, throttles = new_skips, new_throttles

    async def _watch_regulator(self) -> None:
        while True:
            await RisingEdge(self.dut.vr_req_valid_o)
            while as_int(self.dut.vr_req_valid_o) == 1:
                await RisingEdge(self.dut.clk_i)
                if as_int(self.dut.vr_req_valid_o) == 1 and as_int(self.dut.vr_req_ready_i) == 1:
                    rail, vid = as_int(self.dut.vr_req_rail_o), as_int(self.dut.vr_req_vid_o)
                    if rail in self.rail_vid and vid != self.rail_vid[rail]:
                        hit("top.sequencer.event", "voltage_raise" if vid > self.rail_vid[rail] else "voltage_lower")
                    self.rail_vid[rail] = vid

    async def _watch_dividers(self) -> None:
        requests = 0
        while True:
            await ValueChange(self.dut.div_req_o)
            vector = as_int(self.dut.div_req_o)
            values = as_int(self.dut.div_value_o)
            if vector < 0 or values < 0:
                continue
            for domain in range(regmap.NUM_DOMAINS):
                if (vector >> domain) & 1 and not (requests >> domain) & 1:
                    value = (values >> (self.divider_width * domain)) & ((1 << self.divider_width) - 1)
                    if domain in self.divider and value != self.divider[domain]:
                        # a larger divider value is a higher table frequency
                        hit("top.sequencer.event", "frequency_raise" if value > self.divider[domain]
                            else "frequency_lower")
                    self.divider[domain] = value
            requests = vector

    def _on_reset(self, asserted: bool) -> None:
        if asserted:
            self.resets.append(self.env.clock_reset.cycle)
            self.rail_vid.clear()
            self.divider.clear()

    # ---- Registers

    def _drain_apb(self) -> None:
        history = self.env.apb.history
        for completion in history[self.apb_seen:]:
            while self.resets and self.resets[0] <= completion.cycle:
                self.resets.pop(0)
                self.locked = False
                self.last_budget = None
                self.selection.reset()
            self._completion(completion)
        self.apb_seen = len(history)

    def _completion(self, completion) -> None:
        address, data = completion.address, completion.rdata
        word = self.words.get(address)
        hit("top.register.access", "write" if completion.write else "read")
        if completion.waits and apb_timing.over_table_bus(address):
            hit("top.register.access", "table_wait")

        if completion.error:
            if not completion.write:
                cause = "unmapped_read"
            elif completion.strobe != 0xF:
                cause = "strobe"
            elif word is None:
                cause = "unmapped_write"
            elif word[0] == "RO":
                cause = "read_only"
            elif word[1] and self.locked:
                cause = "locked"
            else:
                cause = "pending"
            hit("top.register.error", cause)
            return
        self.selection.completion(completion, completion.sample)

        if completion.write:
            if address == regmap.PMC_GLB_CTRL and completion.wdata & regmap.PMC_CTRL_LOCK:
                self.locked = True
                hit("top.register.access", "lock")
            return

        if data <= 0:
            return
        if address == regmap.PMC_GLB_INT_STATUS:
            for name in INTERRUPTS:
                if data & getattr(regmap, f"PMC_INT_{name.upper()}"):
                    hit("top.interrupt.status", name)
            if data & regmap.PMC_INT_HOT_CHANGE:
                hit("top.thermal.event", "hot_change")
        status = {
            regmap.PMC_GLB_PST_DONE: "pst_done", regmap.PMC_GLB_PST_REFUSED: "pst_refused",
            regmap.PMC_GLB_PST_FAILED: "pst_failed", regmap.PMC_GLB_COEF_DONE: "coef_done",
            regmap.PMC_GLB_TBL_DONE: "tbl_done", regmap.PMC_GLB_TBL_REFUSED: "tbl_refused",
        }.get(address)
        if status:
            hit("top.commit.status", status)
            if status == "pst_done":
                hit("top.sequencer.event", "commit")
        outcome = {
            regmap.PMC_EVT_ACCEPTED: "accepted", regmap.PMC_EVT_DUPLICATE: "duplicate",
            regmap.PMC_EVT_LATE: "late", regmap.PMC_EVT_GAP: "gap", regmap.PMC_EVT_MALFORMED: "malformed",
            regmap.PMC_EVT_STALE_LO: "stale", regmap.PMC_EVT_STALE_HI: "stale",
        }.get(address)
        if outcome:
            hit("top.telemetry.outcome", outcome)
        if address == regmap.PMC_TSN_BAD_INDEX:
            hit("top.thermal.event", "bad_index")
        if address == regmap.PMC_TSN_STATUS:
            if data & 0x1FF:
                hit("top.thermal.event", "hot_set")
            if data >> 16 & 1:
                hit("top.thermal.event", "trip")
        if regmap.PMC_TSN_DOMAIN_TEMP(0) <= address <= regmap.PMC_TSN_DOMAIN_TEMP(regmap.NUM_DOMAINS - 1):
            hit("top.thermal.event", "record")
        if address == regmap.PMC_LIM_STATUS:
            if data & 7 < len(REASONS):
                hit("top.limiter.reason", REASONS[data & 7])
            if data >> 3 & 1:
                hit("top.limiter.flag", "floors_bind")
            if data >> 4 & 1:
                hit("top.limiter.flag", "alert_active")
        if address == regmap.PMC_BUD_BUDGET:
            if self.last_budget is not None and data != self.last_budget:
                hit("top.allocator.event", "publish")
                if data < self.last_budget:
                    hit("top.allocator.event", "drop")
            self.last_budget = data
        if address == regmap.PMC_SEQ_ERROR:
            for lsb, name in ((regmap.PMC_SEQ_ERR_ACK_LSB, "ack_timeout"),
                              (regmap.PMC_SEQ_ERR_READY_LSB, "ready_timeout"),
                              (regmap.PMC_SEQ_ERR_DIV_LSB, "div_timeout")):
                if data >> lsb & 0x1FF:
                    hit("top.sequencer.event", name)
        if address == regmap.PMC_SEQ_BAD_ACK:
            hit("top.sequencer.event", "bad_ack")

    # ---- Export

    def export(self) -> None:
        self._drain_apb()
        if self.file:
            coverage_db.export_to_yaml(self.file)
