# =============================================================================
# ldo.py : per-core LDO control of pmc_ldo, cycle by cycle
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

CLUSTERS          = 8
CORES_PER_CLUSTER = 8
CORES             = CLUSTERS * CORES_PER_CLUSTER
COUNT_MAX         = 0xFFFF_FFFF
LEGS_MAX          = 255
CODE_RESET        = 255
CMP_RESET         = 0b0011
VID_MAX           = 150
LIMIT_MAX         = 15
HINT_MASK         = 0xF
HISTORY           = 4
HOLD_MAX          = 255

BYPASS   = 0
REGULATE = 1
RAMP     = 2
MODE_NAMES = ("bypass", "regulate", "ramp")

# ---- Comparator codes ----------------------------------------------------------

FAR_BELOW = 0b0000
BELOW     = 0b0001
IN_BAND   = 0b0011
ABOVE     = 0b0111
FAR_ABOVE = 0b1111
THERMOMETER = (FAR_BELOW, BELOW, IN_BAND, ABOVE, FAR_ABOVE)
NON_THERMOMETER = tuple(code for code in range(16) if code not in THERMOMETER)

# ---- Registers -----------------------------------------------------------------

LOWERED_BASE   = 0xD40
RAISED_BASE    = 0xD60
BACKOFFS_BASE  = 0xD80
TRANSFERS_BASE = 0xDA0
DROPOUT_BASE   = 0xDC0
BOOSTS_BASE    = 0xDE0
CORE_BASE      = 0xE00
CTRL_BASE      = 0xF00
LIMIT_BASE     = 0xF20
TARGET_BASE    = 0xF40
LOOP_BASE      = 0xF60
FAULT_BASE     = 0xF80
CLEAR_OFFSET   = 0xFA0
BOOST_BASE     = 0xFC0

CTRL_RESET   = 0x0000_FF00
LIMIT_RESET  = 0
TARGET_RESET = 0x0000_FF00
LOOP_RESET   = 0x0420_0804
CORE_RESET   = 0x0000_FF00
BOOST_RESET  = 0x2004_0200
BOOST_RECOMMENDED = BOOST_RESET | 1

WINDOW_MIN    = 1
WINDOW_MAX    = 4
THRESHOLD_MIN = 1

COUNT_NAMES = ("lowered", "raised", "backoffs", "transfers", "dropout", "boosts")
COUNT_REGISTERS = {"LDO_LOWERED": "lowered", "LDO_RAISED": "raised", "LDO_BACKOFFS": "backoffs",
                   "LDO_TRANSFERS": "transfers", "LDO_DROPOUT": "dropout", "LDO_BOOSTS": "boosts"}

# ---- Bench thresholds in VID steps of 5 mV -------------------------------------

NEAR_STEPS = 1
FAR_STEPS  = 4


# boost cases that the tests count, in the order of the rules
BOOST_EVENTS = ("boost", "boost_regulate", "boost_below_255", "boost_enter", "boost_bypass", "boost_ramp",
                "boost_ramp_start", "boost_emergency", "boost_edge", "boost_seq_hold", "boost_rail_fall",
                "boost_rail_rise", "boost_window_end", "hold_restart", "hold_expire", "hold_cleared",
                "hold_dropout", "hold_after_disable")


def split_name(name: str) -> tuple[str, int | None]:
    kind, _, rest = name.partition("[")
    return kind, int(rest[:-1]) if rest else None


# =============================================================================
# Register fields
# =============================================================================


def ctrl_word(enable: bool, mask: int = 0xFF) -> int:
    return int(enable) | (mask & 0xFF) << 8


def target_word(lower: int, upper: int) -> int:
    return (lower & 0xFF) | (upper & 0xFF) << 8


def loop_word(coarse: int = 4, ramp: int = 8, floor: int = 32, holdoff: int = 4) -> int:
    return (coarse & 0xF) | (ramp & 0xFF) << 8 | (floor & 0xFF) << 16 | (holdoff & 0xFF) << 24


def loop_fields(data: int) -> tuple[int, int, int, int]:
    """COARSE, RAMP, FLOOR and HOLDOFF of an LDO_LOOP word."""
    return data & 0xF, (data >> 8) & 0xFF, (data >> 16) & 0xFF, (data >> 24) & 0xFF


def target_refused(data: int) -> bool:
    return (data & 0xFF) > ((data >> 8) & 0xFF)


def loop_refused(data: int) -> bool:
    coarse, ramp, _, _ = loop_fields(data)
    return coarse == 0 or ramp == 0


def boost_word(enable: bool = False, window: int = 2, threshold: int = 4, hold: int = 32) -> int:
    return int(enable) | (window & 0x7) << 8 | (threshold & 0xF) << 16 | (hold & 0xFF) << 24


def boost_fields(data: int) -> tuple[bool, int, int, int]:
    """ENABLE, WINDOW, THRESHOLD and HOLD of an LDO_BOOST word."""
    return bool(data & 1), (data >> 8) & 0x7, (data >> 16) & 0xF, (data >> 24) & 0xFF


def boost_refused(data: int) -> bool:
    _, window, threshold, _ = boost_fields(data)
    return not WINDOW_MIN <= window <= WINDOW_MAX or threshold < THRESHOLD_MIN


def core_word(trim: int, count: int, mode: int, fault: bool) -> int:
    """LDO_CORE[k]: U, COUNT, MODE and FAULT."""
    return (trim & 0xF) | (count & 0xFF) << 8 | (mode & 0x3) << 16 | int(fault) << 24


def thermometer(supply: float, reference: float) -> int:
    """Comparator code of a core supply against its reference, both in VID steps."""
    code = 0
    for bit, offset in enumerate((-FAR_STEPS, -NEAR_STEPS, NEAR_STEPS, FAR_STEPS)):
        if supply > reference + offset:
            code |= 1 << bit
    return code


def in_dropout(mode: int, count: int, cmp: int) -> bool:
    """Regulating at 255 legs with a code below the band or not a thermometer code."""
    return mode == REGULATE and count == LEGS_MAX and (cmp in (FAR_BELOW, BELOW) or cmp not in THERMOMETER)


def count_step(code: int, coarse: int) -> int:
    """Step of the count in regulation for one comparator code; a bad code counts as far below."""
    return {FAR_BELOW: coarse, BELOW: 1, IN_BAND: 0, ABOVE: -1, FAR_ABOVE: -coarse}.get(code, coarse)


# =============================================================================
# Settings
# =============================================================================


@dataclass
class LdoSettings:
    """Settings of one cluster as cfg_i presents them, at the reset values."""

    enable: bool = False
    mask: int = 0xFF
    limit: int = 0
    lower: int = 0
    upper: int = 255
    coarse: int = 4
    ramp: int = 8
    floor: int = 32
    holdoff: int = 4
    boost_enable: bool = False
    boost_window: int = 2
    boost_threshold: int = 4
    boost_hold: int = 32

    def set_register(self, kind: str, data: int) -> None:
        if kind == "LDO_CTRL":
            self.enable = bool(data & 1)
            self.mask = (data >> 8) & 0xFF
        elif kind == "LDO_LIMIT":
            self.limit = data & 0xF
        elif kind == "LDO_TARGET":
            self.lower, self.upper = data & 0xFF, (data >> 8) & 0xFF
        elif kind == "LDO_LOOP":
            self.coarse, self.ramp, self.floor, self.holdoff = loop_fields(data)
        elif kind == "LDO_BOOST":
            self.boost_enable, self.boost_window, self.boost_threshold, self.boost_hold = boost_fields(data)
        else:
            raise KeyError(kind)


@dataclass
class WindowCopy:
    """Settings taken at each restart of the cluster's window."""

    lower: int = 0
    upper: int = 255
    coarse: int = 4
    ramp: int = 8
    floor: int = 32
    holdoff: int = 4

    @classmethod
    def of(cls, settings: LdoSettings) -> "WindowCopy":
        return cls(settings.lower, settings.upper, settings.coarse, settings.ramp, settings.floor, settings.holdoff)


@dataclass(frozen=True)
class Window:
    """vtr_window_t of one cluster in one cycle."""

    restart: bool = True
    take: bool = False
    last: bool = False
    lower: bool = False
    transfer: bool = False

    FIELDS = ("restart", "take", "last", "lower", "transfer")

    @classmethod
    def decode(cls, word: int) -> "Window":
        values = {name: bool(word >> (len(cls.FIELDS) - 1 - index) & 1) for index, name in enumerate(cls.FIELDS)}
        return cls(**values)

    def encode(self) -> int:
        word = 0
        for name in self.FIELDS:
            word = word << 1 | int(getattr(self, name))
        return word


# =============================================================================
# State
# =============================================================================


class CoreState:
    __slots__ = ("cmp", "count", "mode", "trim", "vref", "holdoff", "warned", "fault", "code", "minimum", "past",
                 "hold")

    def __init__(self) -> None:
        self.cmp = CMP_RESET
        self.count = LEGS_MAX
        self.mode = BYPASS
        self.trim = 0
        self.vref = 0
        self.holdoff = 0
        self.warned = False
        self.fault = False
        self.code = CODE_RESET
        self.minimum = CODE_RESET
        # past[i - 1] holds hint_i of cycle t - i
        self.past = [0] * HISTORY
        self.hold = 0


class ClusterState:
    __slots__ = ("rlow", "copy", "lowered", "raised", "backoffs", "transfers", "dropout", "boosts", "staged",
                 "staged_clear")

    def __init__(self) -> None:
        self.rlow = 0
        self.copy = WindowCopy()
        self.lowered = 0
        self.raised = 0
        self.backoffs = 0
        self.transfers = 0
        self.dropout = 0
        self.boosts = 0
        # additions and clear of the cycle before, not yet in the counts
        self.staged = dict.fromkeys(COUNT_NAMES, 0)
        self.staged_clear = False


@dataclass
class CoreStep:
    """Values that one core forms in the current cycle."""

    rise: bool = False
    fall: bool = False
    zero: bool = False
    bad: bool = False
    edge: bool = False
    emergency: bool = False
    enabled: bool = False
    minimum: int = CODE_RESET
    trim: int = 0
    count: int = LEGS_MAX
    mode: int = BYPASS
    vref: int = 0
    fault: bool = False
    holdoff: int = 0
    dropout: bool = False
    fall_seen: int = 0
    clamped: bool = False
    hint_rise: int = 0
    boost: bool = False
    hold: int = 0


@dataclass(frozen=True)
class ChargeView:
    """What the charged-supply rule reads of one core in one cycle.

    Every field is a register or a value of cycle t: mode, count, cmp, vref
    and hold are the core's flops, floor is the window copy, rail is R
    (vid_low of cycle t) and rlow the cluster's flop of it. held is B or
    hold > 0, the boosted or held cycle of the rule.
    """

    mode: int
    count: int
    floor: int
    cmp: int
    thermo: bool
    vref: int
    rail: int
    rlow: int
    boost: bool
    hold: int
    held: bool
    dropout: bool


@dataclass
class LdoInputs:
    """Inputs of pmc_ldo in one cycle, at their reset-free defaults."""

    cmp: list[int] = field(default_factory=lambda: [CMP_RESET] * CORES)
    core_min: list[int] = field(default_factory=lambda: [CODE_RESET] * CORES)
    warning: list[bool] = field(default_factory=lambda: [False] * 2 * CORES)
    emergency_now: list[bool] = field(default_factory=lambda: [False] * CORES)
    windows: list[Window] = field(default_factory=lambda: [Window()] * CLUSTERS)
    vid_low: list[int] = field(default_factory=lambda: [0] * CLUSTERS)
    hold: list[bool] = field(default_factory=lambda: [True] * CLUSTERS)
    fault_clear: int = 0
    clear: int = 0
    # hint_o of pmc_ddt, the hint input flops of the cycle
    hint: list[int] = field(default_factory=lambda: [0] * CORES)


# =============================================================================
# pmc_ldo
# =============================================================================


class LdoModel:
    """Input flops, windows, core trims, fast loops, faults and counts of pmc_ldo.

    evaluate() forms the values of the current cycle from the state and the
    inputs, and step() is the edge that ends it.
    """

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.settings = [LdoSettings() for _ in range(CLUSTERS)]
        self.cores = [CoreState() for _ in range(CORES)]
        self.clusters = [ClusterState() for _ in range(CLUSTERS)]
        self.fault_event = False
        self.pending: list[CoreStep] | None = None
        self.charge_views: list[ChargeView] | None = None
        # additions that reached the counts at the last edge per cluster, before the clear and the saturation
        self.added: list[dict[str, int]] | None = None
        self.cleared = 0
        # event counts survive a reset, so a test can report them over its whole run
        if not hasattr(self, "events"):
            self.events = {name: 0 for name in ("rise", "fall", "zero_hold", "zero_emergency", "zero_edge",
                                                "rail_fall", "enter", "ramp_start", "ramp_end", "bad",
                                                "dropout", "transfer", "clamp")}
        if "boost" not in self.events:
            self.events.update({name: 0 for name in BOOST_EVENTS})

    # ---- register block side ------------------------------------------------

    def set_register(self, name: str, data: int) -> None:
        kind, cluster = split_name(name)
        self.settings[cluster].set_register(kind, data)

    # ---- outputs from flops --------------------------------------------------

    def legs(self) -> list[int]:
        return [core.count for core in self.cores]

    def vrefs(self) -> list[int]:
        return [core.vref for core in self.cores]

    def modes(self) -> list[int]:
        return [core.mode for core in self.cores]

    def bypass(self) -> list[bool]:
        return [all(self.cores[k].mode == BYPASS for k in self.members(c)) for c in range(CLUSTERS)]

    @staticmethod
    def members(cluster: int) -> range:
        return range(CORES_PER_CLUSTER * cluster, CORES_PER_CLUSTER * (cluster + 1))

    def window_minimum(self, core: int) -> int:
        state = self.cores[core]
        return min(state.minimum, state.code)

    def transfer_ok(self) -> list[bool]:
        """All eight cores regulate and none has a window minimum below LOWER, from the unit's flops."""
        result = []
        for c in range(CLUSTERS):
            lower = self.clusters[c].copy.lower
            result.append(self.settings[c].enable and all(
                self.cores[k].trim >= 1 and self.window_minimum(k) >= lower for k in self.members(c)))
        return result

    def core_status(self, core: int) -> int:
        state = self.cores[core]
        return core_word(state.trim, state.count, state.mode, state.fault)

    def fault_bits(self, cluster: int) -> int:
        return sum(1 << j for j, k in enumerate(self.members(cluster)) if self.cores[k].fault)

    # ---- combinational values of the current cycle --------------------------

    def evaluate(self, inputs: LdoInputs) -> list[CoreStep]:
        result = []
        views = []
        for k, state in enumerate(self.cores):
            c = k // CORES_PER_CLUSTER
            settings = self.settings[c]
            cluster = self.clusters[c]
            copy = cluster.copy
            window = inputs.windows[c]
            rail = inputs.vid_low[c]
            fall_seen = cluster.rlow - rail if cluster.rlow > rail else 0
            warning = inputs.warning[2 * k] or inputs.warning[2 * k + 1]
            edge = warning and not state.warned
            emergency = inputs.emergency_now[k]
            selected = settings.enable and bool(settings.mask >> (k % CORES_PER_CLUSTER) & 1)
            enabled = selected and not state.fault
            minimum = min(state.minimum, state.code)
            bad = selected and state.cmp not in THERMOMETER
            zero = not enabled or inputs.hold[c] or emergency or edge

            # boost from the captured hint
            hint_rise = (inputs.hint[k] & HINT_MASK) - state.past[settings.boost_window - 1]
            boost = settings.boost_enable and enabled and hint_rise >= settings.boost_threshold

            # core trim
            rise = (window.last and minimum > copy.upper and state.trim < settings.limit and rail >= state.trim + 1
                    and state.holdoff == 0 and not window.lower and state.mode != RAMP)
            fall = window.last and minimum < copy.lower and state.trim > 0
            if zero:
                window_trim = 0
            elif fall:
                window_trim = state.trim - 1
            elif rise:
                window_trim = state.trim + 1
            else:
                window_trim = state.trim
            trim = max(0, window_trim - fall_seen)

            if not enabled:
                holdoff = 0
            elif emergency or edge:
                holdoff = copy.holdoff
            elif window.last:
                holdoff = max(0, state.holdoff - 1)
            else:
                holdoff = state.holdoff

            # reference
            vref = max(0, rail - trim)

            # fast loop
            if emergency:
                count, mode = LEGS_MAX, BYPASS
            elif state.mode == BYPASS:
                count, mode = LEGS_MAX, REGULATE if trim >= 1 else BYPASS
            elif state.mode == REGULATE and trim >= 1:
                if boost or state.hold > 0:
                    count = LEGS_MAX
                else:
                    count = min(LEGS_MAX, max(copy.floor, state.count + count_step(state.cmp, copy.coarse)))
                mode = REGULATE
            elif boost:
                count, mode = LEGS_MAX, BYPASS
            else:
                count = min(LEGS_MAX, state.count + copy.ramp)
                mode = BYPASS if count == LEGS_MAX else RAMP

            if emergency or mode != REGULATE:
                hold = 0
            elif boost:
                hold = settings.boost_hold
            else:
                hold = max(0, state.hold - 1)

            if bad:
                fault = True
            elif inputs.fault_clear >> k & 1:
                fault = False
            else:
                fault = state.fault

            dropout = in_dropout(state.mode, state.count, state.cmp)
            result.append(CoreStep(rise=rise, fall=fall, zero=zero, bad=bad, edge=edge, emergency=emergency,
                                   enabled=enabled, minimum=minimum, trim=trim, count=count, mode=mode, vref=vref,
                                   fault=fault, holdoff=holdoff, dropout=dropout, fall_seen=fall_seen,
                                   clamped=rail - trim < 0, hint_rise=hint_rise, boost=boost, hold=hold))
            views.append(ChargeView(mode=state.mode, count=state.count, floor=copy.floor, cmp=state.cmp,
                                    thermo=state.cmp in THERMOMETER, vref=state.vref, rail=rail, rlow=cluster.rlow,
                                    boost=boost, hold=state.hold, held=boost or state.hold > 0, dropout=dropout))
        self.pending = result
        self.charge_views = views
        return result

    def charge_inputs(self, inputs: LdoInputs) -> list[ChargeView]:
        """Per core, the values of the current cycle that the charged-supply rule reads."""
        if self.pending is None:
            self.evaluate(inputs)
        return list(self.charge_views)

    # ---- clock edge ---------------------------------------------------------

    def step(self, inputs: LdoInputs) -> list[CoreStep]:
        steps = self.pending if self.pending is not None else self.evaluate(inputs)
        self.pending = None
        events = self.events

        # counts take the additions and the clear of the cycle before
        self.added = []
        self.cleared = 0
        for c, cluster in enumerate(self.clusters):
            self.added.append(cluster.staged)
            self.cleared |= int(cluster.staged_clear) << c
            for name, value in cluster.staged.items():
                if cluster.staged_clear:
                    setattr(cluster, name, value)
                else:
                    setattr(cluster, name, min(COUNT_MAX, getattr(cluster, name) + value))

        # additions and clear of this cycle
        for c, cluster in enumerate(self.clusters):
            members = [steps[k] for k in self.members(c)]
            modes = [self.cores[k].mode for k in self.members(c)]
            cluster.staged = {
                "lowered": sum(1 for s in members if s.rise and not s.zero and not s.fall),
                "raised": sum(1 for s in members if s.fall and not s.zero),
                "backoffs": sum(1 for s, mode in zip(members, modes)
                                if s.enabled and (s.edge or (s.emergency and mode != BYPASS))),
                "transfers": int(inputs.windows[c].transfer),
                "dropout": int(any(s.dropout for s in members)),
                "boosts": sum(1 for s in members if s.boost),
            }
            cluster.staged_clear = bool(inputs.clear >> c & 1)
            events["transfer"] += cluster.staged["transfers"]
            events["dropout"] += cluster.staged["dropout"]

        # cores
        fault_set = False
        for k, (state, s) in enumerate(zip(self.cores, steps)):
            c = k // CORES_PER_CLUSTER
            window = inputs.windows[c]
            if s.trim > state.trim:
                events["rise"] += 1
            if s.fall and not s.zero:
                events["fall"] += 1
            if s.zero and state.trim:
                if s.emergency:
                    events["zero_emergency"] += 1
                elif s.edge:
                    events["zero_edge"] += 1
                elif inputs.hold[c]:
                    events["zero_hold"] += 1
            if s.fall_seen and state.trim:
                events["rail_fall"] += 1
            if state.mode == BYPASS and s.mode == REGULATE:
                events["enter"] += 1
            if state.mode == REGULATE and s.mode != REGULATE and not s.emergency:
                events["ramp_start"] += 1
            if state.mode == RAMP and s.mode == BYPASS:
                events["ramp_end"] += 1
            if s.bad:
                events["bad"] += 1
            if s.clamped:
                events["clamp"] += 1
            self._count_boost(k, state, s, inputs)
            # a set that meets a clear in the same cycle raises the event again
            fault_set = fault_set or (s.bad and (not state.fault or bool(inputs.fault_clear >> k & 1)))

            state.trim = s.trim
            state.count = s.count
            state.mode = s.mode
            state.vref = s.vref
            state.holdoff = s.holdoff
            state.fault = s.fault
            if window.restart:
                state.minimum = CODE_RESET
            elif window.take:
                state.minimum = s.minimum
            state.warned = inputs.warning[2 * k] or inputs.warning[2 * k + 1]
            state.code = inputs.core_min[k] & 0xFF
            state.cmp = inputs.cmp[k] & 0xF
            state.hold = s.hold
            state.past = [inputs.hint[k] & HINT_MASK] + state.past[:HISTORY - 1]

        for c, cluster in enumerate(self.clusters):
            cluster.rlow = inputs.vid_low[c]
            if inputs.windows[c].restart:
                cluster.copy = WindowCopy.of(self.settings[c])
        self.fault_event = fault_set
        self.charge_views = None
        return steps

    def _count_boost(self, k: int, state: CoreState, s: CoreStep, inputs: LdoInputs) -> None:
        events = self.events
        c = k // CORES_PER_CLUSTER
        if state.hold and s.mode != REGULATE:
            events["hold_cleared"] += 1
        if state.hold == 1 and not s.boost and s.mode == REGULATE:
            events["hold_expire"] += 1
        if state.hold and not self.settings[c].boost_enable:
            events["hold_after_disable"] += 1
        if s.dropout and state.hold:
            events["hold_dropout"] += 1
        if not s.boost:
            return
        events["boost"] += 1
        if s.emergency:
            events["boost_emergency"] += 1
            return
        if s.edge:
            events["boost_edge"] += 1
        if inputs.hold[c] and state.mode != BYPASS:
            events["boost_seq_hold"] += 1
        if s.fall_seen and state.mode != BYPASS:
            events["boost_rail_fall"] += 1
        if inputs.vid_low[c] > self.clusters[c].rlow and state.mode == REGULATE:
            events["boost_rail_rise"] += 1
        if inputs.windows[c].last:
            events["boost_window_end"] += 1
        if state.mode == REGULATE and s.mode == REGULATE:
            events["boost_regulate"] += 1
            if state.count < LEGS_MAX:
                events["boost_below_255"] += 1
            if state.hold:
                events["hold_restart"] += 1
        elif state.mode == REGULATE:
            events["boost_ramp_start"] += 1
        elif state.mode == RAMP:
            events["boost_ramp"] += 1
        elif s.mode == REGULATE:
            events["boost_enter"] += 1
        else:
            events["boost_bypass"] += 1

    # ---- register reads -----------------------------------------------------

    def read(self, name: str) -> int | None:
        """Value of an LDO status register in the current cycle, or None if not one of the unit's."""
        kind, index = split_name(name)
        if kind in COUNT_REGISTERS:
            return getattr(self.clusters[index], COUNT_REGISTERS[kind])
        if kind == "LDO_CORE":
            return self.core_status(index)
        if kind == "LDO_FAULT":
            return self.fault_bits(index)
        return None
