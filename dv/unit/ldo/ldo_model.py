# =============================================================================
# ldo_model.py : bench view of the LDO reference model
# =============================================================================

from __future__ import annotations

import sys
from dataclasses import dataclass, field, fields
from pathlib import Path

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from pmc_model import ldo as reference  # noqa: E402
from pmc_model.charge import ChargedLdoModel  # noqa: E402

NUM_CLUSTERS = reference.CLUSTERS
CORES_PER_CLUSTER = reference.CORES_PER_CLUSTER
NUM_CORES = reference.CORES
NUM_MONITORS = 2 * NUM_CORES
LEGS_MAX = reference.LEGS_MAX
CODE_MAX = 255

BYPASS, REGULATE, RAMP = reference.BYPASS, reference.REGULATE, reference.RAMP
MODE_NAMES = ["Bypass", "Regulate", "Ramp"]

FAR_BELOW, BELOW, IN_BAND, ABOVE, FAR_ABOVE = reference.THERMOMETER
THERMOMETER = reference.THERMOMETER

# ---- Settings and window layouts ----------------------------------------------------


@dataclass
class Settings:
    """LDO_CTRL, LDO_LIMIT, LDO_TARGET, LDO_LOOP and LDO_BOOST of one cluster."""

    enable: int = 0
    mask: int = 0xFF
    limit: int = 0
    lower: int = 0
    upper: int = 255
    coarse: int = 4
    ramp: int = 8
    floor: int = 32
    holdoff: int = 4
    boost_enable: int = 0
    boost_window: int = 2
    boost_threshold: int = 4
    boost_hold: int = 32

    WIDTHS = (1, 8, 4, 8, 8, 4, 8, 8, 8, 1, 3, 4, 8)

    def pack(self) -> int:
        """Layout of ldo_cluster_t, enable in the top bit."""
        word = 0
        for item, width in zip(fields(self), self.WIDTHS):
            word = (word << width) | (getattr(self, item.name) & ((1 << width) - 1))
        return word


SETTINGS_W = sum(Settings.WIDTHS)


@dataclass
class Window:
    """vtr_window_t of one cluster."""

    restart: int = 0
    take: int = 0
    last: int = 0
    lower: int = 0
    transfer: int = 0

    def pack(self) -> int:
        return (self.restart << 4) | (self.take << 3) | (self.last << 2) | (self.lower << 1) | self.transfer


@dataclass
class Inputs:
    """Every input of the unit in one cycle."""

    settings: list[Settings] = field(default_factory=lambda: [Settings() for _ in range(NUM_CLUSTERS)])
    cmp: list[int] = field(default_factory=lambda: [IN_BAND] * NUM_CORES)
    core_min: list[int] = field(default_factory=lambda: [CODE_MAX] * NUM_CORES)
    warning: list[int] = field(default_factory=lambda: [0] * NUM_MONITORS)
    emergency: list[int] = field(default_factory=lambda: [0] * NUM_CORES)
    window: list[Window] = field(default_factory=lambda: [Window() for _ in range(NUM_CLUSTERS)])
    vid_low: list[int] = field(default_factory=lambda: [0] * NUM_CLUSTERS)
    hold: list[int] = field(default_factory=lambda: [0] * NUM_CLUSTERS)
    fault_clear: list[int] = field(default_factory=lambda: [0] * NUM_CORES)
    clear: list[int] = field(default_factory=lambda: [0] * NUM_CLUSTERS)
    hint: list[int] = field(default_factory=lambda: [0] * NUM_CORES)


# index of each count in Cluster.counts and in the status word
LOWERED, RAISED, BACKOFFS, TRANSFERS, DROPOUT, BOOSTS = range(6)
COUNT_NAMES = list(reference.COUNT_NAMES)


@dataclass
class Events:
    """What one core did in one cycle, for the directed tests."""

    rise: bool = False
    fall: bool = False
    zero: bool = False
    d: int = 0
    bad: bool = False
    dropout: bool = False
    boost: bool = False


class Core:
    """One core of the reference model, with u named as in the spec."""

    def __init__(self, state: reference.CoreState, charge: int) -> None:
        self.state = state
        self.charge = charge

    def __getattr__(self, name: str):
        return getattr(self.state, "trim" if name == "u" else name)


@dataclass
class Cluster:
    counts: list[int]
    bypass: int


# ---- Model ------------------------------------------------------------------------


def reference_inputs(now: Inputs) -> reference.LdoInputs:
    return reference.LdoInputs(
        cmp=[code & 0xF for code in now.cmp],
        core_min=list(now.core_min),
        warning=[bool(flag) for flag in now.warning],
        emergency_now=[bool(flag) for flag in now.emergency],
        windows=[reference.Window(bool(w.restart), bool(w.take), bool(w.last), bool(w.lower), bool(w.transfer))
                 for w in now.window],
        vid_low=list(now.vid_low),
        hold=[bool(flag) for flag in now.hold],
        fault_clear=sum(int(bool(flag)) << k for k, flag in enumerate(now.fault_clear)),
        clear=sum(int(bool(flag)) << c for c, flag in enumerate(now.clear)),
        hint=list(now.hint),
    )


class LdoModel:
    """pmc_ldo as the reference model and its charge register give it."""

    def __init__(self) -> None:
        self.unit = ChargedLdoModel()
        self.reset()

    def reset(self) -> None:
        self.unit.reset()
        self.events = [Events() for _ in range(NUM_CORES)]

    def apply(self, now: Inputs) -> None:
        """cfg_i of the cycle, which the unit reads directly for ENABLE, MASK, LIMIT and the boost."""
        for c, settings in enumerate(now.settings):
            target = self.unit.settings[c]
            for item in fields(settings):
                value = getattr(settings, item.name)
                setattr(target, item.name, bool(value) if item.name.endswith("enable") else value)

    # ---- Outputs --------------------------------------------------------------

    @property
    def cores(self) -> list[Core]:
        return [Core(state, charge) for state, charge in zip(self.unit.cores, self.unit.charge)]

    @property
    def clusters(self) -> list[Cluster]:
        bypass = self.unit.bypass()
        return [Cluster([getattr(cluster, name) for name in COUNT_NAMES], int(bypass[c]))
                for c, cluster in enumerate(self.unit.clusters)]

    @property
    def fault_event(self) -> int:
        return int(self.unit.fault_event)

    def transfer_ok(self, now: Inputs) -> list[int]:
        """Combinational from the state and ENABLE of the same cycle."""
        self.apply(now)
        return [int(ok) for ok in self.unit.transfer_ok()]

    def regulating(self) -> list[int]:
        return [int(flag) for flag in self.unit.regulating()]

    def charges(self) -> list[int]:
        return list(self.unit.charge)

    # ---- Cycle ----------------------------------------------------------------

    def step(self, now: Inputs) -> None:
        """Apply the edge that ends the cycle with inputs now."""
        self.apply(now)
        steps = self.unit.step(reference_inputs(now))
        self.events = [Events(s.rise, s.fall, s.zero, s.fall_seen, s.bad, s.dropout, s.boost) for s in steps]
