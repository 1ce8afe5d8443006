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
CORE_BASE      = 0xE00
CTRL_BASE      = 0xF00
LIMIT_BASE     = 0xF20
TARGET_BASE    = 0xF40
LOOP_BASE      = 0xF60
FAULT_BASE     = 0xF80
CLEAR_OFFSET   = 0xFA0

CTRL_RESET   = 0x0000_FF00
LIMIT_RESET  = 0
TARGET_RESET = 0x0000_FF00
LOOP_RESET   = 0x0420_0804
CORE_RESET   = 0x0000_FF00

COUNT_NAMES = ("lowered", "raised", "backoffs", "transfers", "dropout")
COUNT_REGISTERS = {"LDO_LOWERED": "lowered", "LDO_RAISED": "raised", "LDO_BACKOFFS": "backoffs",
                   "LDO_TRANSFERS": "transfers", "LDO_DROPOUT": "dropout"}

# ---- Bench thresholds in VID steps of 5 mV -------------------------------------

NEAR_STEPS = 1
FAR_STEPS  = 4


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
    __slots__ = ("cmp", "count", "mode", "trim", "vref", "holdoff", "warned", "fault", "code", "minimum")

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


class ClusterState:
    __slots__ = ("rlow", "copy", "lowered", "raised", "backoffs", "transfers", "dropout")

    def __init__(self) -> None:
        self.rlow = 0
        self.copy = WindowCopy()
        self.lowered = 0
        self.raised = 0
        self.backoffs = 0
        self.transfers = 0
        self.dropout = 0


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
        # additions of the last edge per cluster, before the clear and the saturation
        self.added: list[dict[str, int]] | None = None
        self.cleared = 0
        # event counts survive a reset, so a test can report them over its whole run
        if not hasattr(self, "events"):
            self.events = {name: 0 for name in ("rise", "fall", "zero_hold", "zero_emergency", "zero_edge",
                                                "rail_fall", "enter", "ramp_start", "ramp_end", "bad",
                                                "dropout", "transfer", "clamp")}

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
                count = min(LEGS_MAX, max(copy.floor, state.count + count_step(state.cmp, copy.coarse)))
                mode = REGULATE
            else:
                count = min(LEGS_MAX, state.count + copy.ramp)
                mode = BYPASS if count == LEGS_MAX else RAMP

            if bad:
                fault = True
            elif inputs.fault_clear >> k & 1:
                fault = False
            else:
                fault = state.fault

            dropout = state.mode == REGULATE and state.count == LEGS_MAX and \
                (state.cmp in (FAR_BELOW, BELOW) or state.cmp not in THERMOMETER)
            result.append(CoreStep(rise=rise, fall=fall, zero=zero, bad=bad, edge=edge, emergency=emergency,
                                   enabled=enabled, minimum=minimum, trim=trim, count=count, mode=mode, vref=vref,
                                   fault=fault, holdoff=holdoff, dropout=dropout, fall_seen=fall_seen,
                                   clamped=rail - trim < 0))
        self.pending = result
        return result

    # ---- clock edge ---------------------------------------------------------

    def step(self, inputs: LdoInputs) -> list[CoreStep]:
        steps = self.pending if self.pending is not None else self.evaluate(inputs)
        self.pending = None
        events = self.events

        # counts
        self.added = []
        self.cleared = inputs.clear
        for c, cluster in enumerate(self.clusters):
            members = [steps[k] for k in self.members(c)]
            modes = [self.cores[k].mode for k in self.members(c)]
            added = {
                "lowered": sum(1 for s in members if s.rise and not s.zero and not s.fall),
                "raised": sum(1 for s in members if s.fall and not s.zero),
                "backoffs": sum(1 for s, mode in zip(members, modes)
                                if s.enabled and (s.edge or (s.emergency and mode != BYPASS))),
                "transfers": int(inputs.windows[c].transfer),
                "dropout": int(any(s.dropout for s in members)),
            }
            self.added.append(added)
            for name, value in added.items():
                if inputs.clear >> c & 1:
                    setattr(cluster, name, value)
                else:
                    setattr(cluster, name, min(COUNT_MAX, getattr(cluster, name) + value))
            events["transfer"] += added["transfers"]
            events["dropout"] += added["dropout"]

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

        for c, cluster in enumerate(self.clusters):
            cluster.rlow = inputs.vid_low[c]
            if inputs.windows[c].restart:
                cluster.copy = WindowCopy.of(self.settings[c])
        self.fault_event = fault_set
        return steps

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
