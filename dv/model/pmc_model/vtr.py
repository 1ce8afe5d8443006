# =============================================================================
# vtr.py : trim decisions of pmc_vtr and trim rules of pmc_seq
# =============================================================================

from __future__ import annotations

import re
from dataclasses import dataclass, field
from fractions import Fraction
from pathlib import Path

import regmap

from .sequencer import ENTRIES, VID_MAX

CLUSTERS = 8
MONITORS_PER_CLUSTER = 16
COUNT_MAX = 0xFFFF_FFFF
MINIMUM_RESET = 255
# minima a window ignores after its restart, the lag of the minimum pipeline
LAG_CYCLES = 2
TRIM_MAX = 31

KEEP = 0
LOWER = 1
RAISE = 2
BACKOFF = 3
CLEAR = 4
COMMAND_NAMES = ("keep", "lower", "raise", "backoff", "clear")
# one-hot trim_cmd_e code of each command, TrimKeep with no bit set
COMMAND_W = 4
COMMAND_CODES = (0b0000, 0b0001, 0b0010, 0b0100, 0b1000)

WINDOW_RANGE  = (regmap.PMC_VTR_WINDOW_MIN, regmap.PMC_VTR_WINDOW_MAX)
BACKOFF_RANGE = (regmap.PMC_VTR_BACKOFF_MIN, regmap.PMC_VTR_BACKOFF_MAX)

TARGET_RESET = regmap.PMC_VTR_TARGET_RESET
WINDOW_RESET = regmap.PMC_VTR_WINDOW_RESET

MEMORY_LSB = regmap.PMC_VTR_MEMORY_LSB

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "common" / "pmc_pkg.sv"


# =============================================================================
# Register fields
# =============================================================================


def target_fields(data: int) -> tuple[int, int]:
    """LOWER and UPPER of a VTR_TARGET word."""
    return (data >> regmap.PMC_VTR_LOWER_LSB) & 0xFF, (data >> regmap.PMC_VTR_UPPER_LSB) & 0xFF


def window_fields(data: int) -> tuple[int, int, int]:
    """WINDOW K, BACKOFF B and HOLDOFF of a VTR_WINDOW word."""
    return ((data >> regmap.PMC_VTR_WINDOW_LSB) & 0x1FF, (data >> regmap.PMC_VTR_BACKOFF_LSB) & 0x1F,
            (data >> regmap.PMC_VTR_HOLDOFF_LSB) & 0xFF)


def target_word(lower: int, upper: int) -> int:
    return (lower << regmap.PMC_VTR_LOWER_LSB) | (upper << regmap.PMC_VTR_UPPER_LSB)


def window_word(window: int, backoff: int, holdoff: int) -> int:
    return ((window << regmap.PMC_VTR_WINDOW_LSB) | (backoff << regmap.PMC_VTR_BACKOFF_LSB)
            | (holdoff << regmap.PMC_VTR_HOLDOFF_LSB))


def target_refused(data: int) -> bool:
    lower, upper = target_fields(data)
    return lower > upper


def window_refused(data: int) -> bool:
    window, backoff, _ = window_fields(data)
    return not (WINDOW_RANGE[0] <= window <= WINDOW_RANGE[1] and BACKOFF_RANGE[0] <= backoff <= BACKOFF_RANGE[1])


def split_name(name: str) -> tuple[str, int]:
    """'VTR_WINDOW[3]' -> ('VTR_WINDOW', 3)."""
    kind, _, rest = name.partition("[")
    return kind, int(rest[:-1])


@dataclass
class TrimSettings:
    """Settings of one cluster as cfg_i presents them, at the header's reset values."""

    enable: bool = False
    limit: int = 0
    lower: int = field(default=target_fields(TARGET_RESET)[0])
    upper: int = field(default=target_fields(TARGET_RESET)[1])
    window: int = field(default=window_fields(WINDOW_RESET)[0])
    backoff: int = field(default=window_fields(WINDOW_RESET)[1])
    holdoff: int = field(default=window_fields(WINDOW_RESET)[2])

    def set_register(self, kind: str, data: int) -> None:
        if kind == "VTR_CTRL":
            self.enable = bool(data & regmap.PMC_VTR_CTRL_ENABLE)
        elif kind == "VTR_LIMIT":
            self.limit = (data >> regmap.PMC_VTR_LIMIT_LSB) & 0x1F
        elif kind == "VTR_TARGET":
            self.lower, self.upper = target_fields(data)
        elif kind == "VTR_WINDOW":
            self.window, self.backoff, self.holdoff = window_fields(data)
        else:
            raise KeyError(kind)


# =============================================================================
# Sequencer state toward pmc_vtr (seq_trim_t)
# =============================================================================


@dataclass(frozen=True)
class SeqTrim:
    settled: bool = False
    backoff_ack: bool = False
    trim: int = 0
    implied: int = 0
    untrimmed: bool = True
    deeper: bool = False
    memory: int = 0

    # fields of seq_trim_t in packed order, first field in the high bits
    FIELDS = (("settled", 1), ("backoff_ack", 1), ("trim", 5), ("implied", 8), ("untrimmed", 1), ("deeper", 1),
              ("memory", 5))
    WIDTH = sum(width for _, width in FIELDS)

    @classmethod
    def decode(cls, word: int, fields: tuple[tuple[str, int], ...] | None = None) -> "SeqTrim":
        values = {}
        shift = sum(width for _, width in fields or cls.FIELDS)
        for name, width in fields or cls.FIELDS:
            shift -= width
            value = (word >> shift) & ((1 << width) - 1)
            values[name] = bool(value) if width == 1 else value
        return cls(**values)

    def encode(self, fields: tuple[tuple[str, int], ...] | None = None) -> int:
        word = 0
        for name, width in fields or self.FIELDS:
            word = (word << width) | (int(getattr(self, name)) & ((1 << width) - 1))
        return word


def package_fields(path: Path = PACKAGE) -> tuple[tuple[str, int], ...]:
    """Fields of seq_trim_t as the design package declares them, in packed order."""
    text = re.sub(r"//[^\n]*", "", path.read_text())
    widths = {name: int(value) for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;",
                                                             text)}
    types = {"logic": 1}
    for high, name in re.findall(r"typedef\s+logic\s*\[\s*(\w+)\s*-\s*1\s*:\s*0\s*\]\s*(\w+)\s*;", text):
        if high in widths:
            types[name] = widths[high]
    match = re.search(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*seq_trim_t\s*;", text)
    if match is None:
        raise ValueError(f"{path.name}: no seq_trim_t")
    fields = []
    for declaration in filter(str.strip, match.group(1).split(";")):
        parts = re.fullmatch(r"\s*(\w+)\s*(?:\[\s*(\w+)\s*-\s*1\s*:\s*0\s*\])?\s*(\w+)\s*", declaration)
        if parts is None or parts.group(1) not in types or (parts.group(2) and parts.group(1) != "logic"):
            raise ValueError(f"{path.name}: unparsed seq_trim_t field {declaration.strip()!r}")
        kind, high, name = parts.groups()
        if high is not None and high not in widths:
            raise ValueError(f"{path.name}: seq_trim_t field {name} of unknown width {high}")
        fields.append((name, widths[high] if high else types[kind]))
    unknown = {name for name, _ in fields} - {name for name, _ in SeqTrim.FIELDS}
    if unknown:
        raise ValueError(f"{path.name}: seq_trim_t fields {sorted(unknown)} unknown to the model")
    return tuple(fields)


def status_word(trim: int, implied: int, memory: int) -> int:
    """VTR_STATUS: TRIM, IMPLIED and MEMORY."""
    return ((trim << regmap.PMC_VTR_TRIM_LSB) | (implied << regmap.PMC_VTR_IMPLIED_LSB)
            | (memory << MEMORY_LSB))


# =============================================================================
# Decision unit (pmc_vtr), one cluster
# =============================================================================


class ClusterTrim:
    __slots__ = ("strobes", "minimum", "lag", "lower", "upper", "window", "holdoff", "warning", "lowered", "raised",
                 "backoffs")

    def __init__(self) -> None:
        self.strobes = 0
        self.minimum = MINIMUM_RESET
        self.lag = LAG_CYCLES
        # targets and K of the current window, copied at each restart
        self.lower = 0
        self.upper = 255
        self.window = window_fields(WINDOW_RESET)[0]
        self.holdoff = 0
        self.warning = False
        self.lowered = 0
        self.raised = 0
        self.backoffs = 0


@dataclass
class Decision:
    """Command of one cluster in the current cycle and why it was taken."""

    command: int
    reason: str
    window_end: bool = False
    minimum: int = MINIMUM_RESET
    restart: bool = False
    count: str | None = None
    transfer: bool = False
    take: bool = False


class TrimDecisionModel:
    """Observation windows, targets, back-off, hold-off and counts of pmc_vtr.

    evaluate() gives the commands of the current cycle from the state and the
    inputs of that cycle, and step() is the edge that ends it.
    """

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.settings = [TrimSettings() for _ in range(CLUSTERS)]
        self.clusters = [ClusterTrim() for _ in range(CLUSTERS)]
        self.pending: list[Decision] | None = None
        # transfer_ok_i from pmc_ldo, set by the bench before each evaluate
        self.transfer_ok = [False] * CLUSTERS
        self.windows: list[tuple[bool, bool, bool, bool, bool]] = [(True, False, False, False, False)] * CLUSTERS
        # event counts survive a reset, so a test can report them over its whole run
        if not hasattr(self, "counts"):
            self.counts = {name: 0 for name in ("window_end", "lowered", "raised", "kept", "held_off", "at_limit",
                                                "backoff_edge", "backoff_walk", "emergency", "clear_meets_count",
                                                "memory_step", "memory_step_at_end", "transfer")}

    # ---- register block side ------------------------------------------------

    def set_register(self, name: str, data: int) -> None:
        kind, cluster = split_name(name)
        self.settings[cluster].set_register(kind, data)

    # ---- combinational values of the current cycle --------------------------

    @staticmethod
    def cluster_flag(flags: list[bool], cluster: int) -> bool:
        first = MONITORS_PER_CLUSTER * cluster
        return any(flags[first:first + MONITORS_PER_CLUSTER])

    def evaluate(self, strobe: bool, cluster_min: list[int], warning: list[bool], emergency: list[bool],
                 droop_busy: list[bool], seq: list[SeqTrim]) -> list[Decision]:
        result = []
        for c, state in enumerate(self.clusters):
            settings = self.settings[c]
            warn = self.cluster_flag(warning, c)
            emer = self.cluster_flag(emergency, c)
            trim = seq[c].trim
            minimum = min(state.minimum, cluster_min[c] & 0xFF)
            quiet = settings.enable and seq[c].settled and not droop_busy[c] and not warn and not emer
            window_end = quiet and strobe and state.lag == 0 and state.strobes == state.window - 1

            if not settings.enable:
                decision = Decision(CLEAR, "disabled")
            elif emer:
                decision = Decision(CLEAR, "emergency")
            elif warn and not state.warning:
                decision = Decision(BACKOFF, "warning_edge", count="backoffs")
            elif warn and seq[c].backoff_ack:
                decision = Decision(BACKOFF, "backoff_ack", count="backoffs")
            elif window_end and minimum > state.upper and trim < settings.limit and state.holdoff == 0:
                decision = Decision(LOWER, "above_upper", count="lowered")
            elif window_end and minimum < state.lower and trim > 0:
                decision = Decision(RAISE, "below_lower", count="raised")
            elif window_end and minimum >= state.lower and self.transfer_ok[c] and trim < settings.limit \
                    and state.holdoff == 0:
                decision = Decision(LOWER, "transfer", count="lowered", transfer=True)
            elif quiet and seq[c].deeper and trim < settings.limit and state.holdoff == 0:
                decision = Decision(LOWER, "memory_step", count="lowered")
            elif window_end and minimum > state.upper:
                decision = Decision(KEEP, "held_off" if state.holdoff else "at_limit")
            elif window_end and minimum < state.lower:
                decision = Decision(KEEP, "untrimmed")
            else:
                decision = Decision(KEEP, "window_end" if window_end else "none")
            decision.window_end = window_end
            decision.minimum = minimum
            decision.restart = not quiet or decision.command != KEEP or window_end
            decision.take = not decision.restart and state.lag == 0
            result.append(decision)
        self.pending = result
        self.windows = [(d.restart, d.take, d.window_end, d.command == LOWER, d.transfer) for d in result]
        return result

    # ---- clock edge ---------------------------------------------------------

    def step(self, strobe: bool, cluster_min: list[int], warning: list[bool], emergency: list[bool],
             droop_busy: list[bool], seq: list[SeqTrim], clears: int = 0) -> list[Decision]:
        """Edge at the end of the current cycle; clears holds the VTR_CLEAR bits of this cycle."""
        decisions = self.pending if self.pending is not None else \
            self.evaluate(strobe, cluster_min, warning, emergency, droop_busy, seq)
        self.pending = None
        for c, (state, decision) in enumerate(zip(self.clusters, decisions)):
            settings = self.settings[c]

            # model counts
            if decision.window_end:
                self.counts["window_end"] += 1
                self.counts[{LOWER: "lowered", RAISE: "raised"}.get(decision.command, "kept")] += 1
                if decision.reason == "held_off":
                    self.counts["held_off"] += 1
                elif decision.reason == "at_limit":
                    self.counts["at_limit"] += 1
            if decision.reason == "memory_step":
                self.counts["memory_step"] += 1
                if decision.window_end:
                    self.counts["memory_step_at_end"] += 1
            if decision.transfer:
                self.counts["transfer"] += 1
            if decision.reason == "warning_edge":
                self.counts["backoff_edge"] += 1
            elif decision.reason == "backoff_ack":
                self.counts["backoff_walk"] += 1
            elif decision.reason == "emergency":
                self.counts["emergency"] += 1

            # saturating counts and their clear
            for name in ("lowered", "raised", "backoffs"):
                counted = decision.count == name
                if clears >> c & 1:
                    if counted:
                        self.counts["clear_meets_count"] += 1
                    setattr(state, name, 1 if counted else 0)
                elif counted:
                    setattr(state, name, min(COUNT_MAX, getattr(state, name) + 1))

            # hold-off in windows
            if not settings.enable:
                state.holdoff = 0
            elif decision.reason in ("emergency", "warning_edge", "backoff_ack"):
                state.holdoff = settings.holdoff
            elif decision.window_end and state.holdoff:
                state.holdoff -= 1

            # observation window
            if decision.restart:
                state.strobes = 0
                state.minimum = MINIMUM_RESET
                state.lag = LAG_CYCLES
                state.lower, state.upper, state.window = settings.lower, settings.upper, settings.window
            elif state.lag:
                state.lag -= 1
            else:
                state.strobes += int(strobe)
                state.minimum = decision.minimum

            state.warning = self.cluster_flag(warning, c)
        return decisions

    # ---- register reads -----------------------------------------------------

    def read(self, name: str) -> int | None:
        """Count register value held in the current cycle, or None if not a count of this unit."""
        kind, _, rest = name.partition("[")
        names = {"VTR_LOWERED": "lowered", "VTR_RAISED": "raised", "VTR_BACKOFFS": "backoffs"}
        if kind not in names:
            return None
        return getattr(self.clusters[int(rest[:-1])], names[kind])


# =============================================================================
# Sequencer trim rules (pmc_seq)
# =============================================================================


def wanted_vid(table_vid: int, trim: int) -> int:
    """Rail VID a settled domain wants at trim t."""
    return max(0, table_vid - trim)


def backoff_trim(table_vid: int, vid_high: int, backoff: int, base: int | None = None) -> int:
    """t after a back-off: the rail at least B steps above the high end of its range, t at least one lower."""
    wanted = max(0, table_vid - vid_high - backoff)
    if base is None:
        return wanted
    return min(base - 1, wanted) if base > 0 else 0


def apply_command(command: int, trim: int, settled: bool, limit: int, table_vid: int, vid_high: int,
                  backoff: int, base: int | None = None) -> int:
    """t at the end of the cycle: the command acting on the base (t unless a transition gave another)."""
    if base is None:
        base = trim
    if command == LOWER:
        return trim + 1 if settled and trim < limit and trim < table_vid else base
    if command == RAISE:
        return base - 1 if base > 0 else 0
    if command == BACKOFF:
        return backoff_trim(table_vid, vid_high, backoff, base)
    if command == CLEAR:
        return 0
    return base


def slower_entry_trim(trim: int, old_vid: int, new_vid: int) -> int:
    """t after a transition to a slower entry: the rail is never raised by it."""
    return max(0, trim - (old_vid - new_vid))


def sequencer_trim(command: int, trim: int, settled: bool, limit: int, table_vid: int, vid_high: int, backoff: int,
                   forced_zero: bool = False, old_entry: int | None = None, new_entry: int | None = None,
                   old_vid: int | None = None) -> int:
    """t of a domain at the end of a cycle by the sequencer's trim rules, first rule winning.

    forced_zero covers rule 1 (trimming disabled, point not known, checked
    commit, divider timeout, goal divider above div_high). old_entry and
    new_entry are given for a cycle in which the goal entry changes, a first
    goal after reset having old_entry None; table_vid is then the new row's.
    """
    if forced_zero:
        return 0
    if new_entry is not None and (old_entry is None or new_entry > old_entry):
        return apply_command(command, 0, False, limit, table_vid, vid_high, backoff, base=0)
    if new_entry is not None:
        base = slower_entry_trim(trim, old_vid, table_vid)
        return apply_command(command, trim, False, limit, table_vid, vid_high, backoff, base=base)
    return apply_command(command, trim, settled, limit, table_vid, vid_high, backoff)


# =============================================================================
# Trim memory (pmc_seq)
# =============================================================================


def forgets(enable: bool, command: int, known: bool, commit_checked: bool = False, timeout: bool = False) -> bool:
    """The memory of every entry is cleared at the end of the cycle.

    timeout covers a rail or divider timeout bit that is set or fires in the
    cycle, and commit_checked a checked commit waiting for its flip.
    """
    return not enable or command in (CLEAR, BACKOFF) or not known or commit_checked or timeout


class TrimMemory:
    """m[i] of every cluster domain and entry, the trim last in force while settled at entry i."""

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.values = [[0] * ENTRIES for _ in range(CLUSTERS)]

    def memory(self, cluster: int, entry: int) -> int:
        return self.values[cluster][entry]

    def deeper(self, cluster: int, entry: int, trim: int) -> bool:
        return self.values[cluster][entry] > trim

    def forget(self, cluster: int) -> None:
        self.values[cluster] = [0] * ENTRIES

    def step(self, cluster: int, entry: int, settled: bool, trim: int, next_trim: int, forget: bool) -> str:
        """Edge at the end of a cycle with goal entry, t and the t of the next cycle; returns what it did."""
        if forget:
            had = any(self.values[cluster])
            self.forget(cluster)
            return "forgot" if had else "zero"
        deeper = self.deeper(cluster, entry, trim)
        if settled and (not deeper or next_trim < trim):
            old = self.values[cluster][entry]
            self.values[cluster][entry] = next_trim
            if deeper:
                return "raise_ends_climb"
            return "written" if next_trim != old else "kept"
        return "climbing" if settled and deeper else "frozen"


def implied_trim(table_vid: int, vid_low: int, known: bool) -> int:
    """VTR_STATUS.IMPLIED: the trim that the rail range implies."""
    return max(0, table_vid - vid_low) if known else 0


def trimmed_values(vid: int) -> tuple[int, int]:
    """V squared (U1.15) and 1/V (U2.14) of a VID, rounded from the exact decimal voltage."""
    if not 0 <= vid <= VID_MAX:
        raise ValueError(f"VID {vid} outside 0 to {VID_MAX}")
    volts = Fraction(450 + 5 * vid, 1000)
    return round(volts * volts * 2 ** 15), round(Fraction(2 ** 14) / volts)


VSQ_TABLE = [trimmed_values(vid)[0] for vid in range(VID_MAX + 1)]
VINV_TABLE = [trimmed_values(vid)[1] for vid in range(VID_MAX + 1)]
