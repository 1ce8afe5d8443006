# =============================================================================
# ldo_model.py : cycle model of the per-core LDO control
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

NUM_CLUSTERS = 8
CORES_PER_CLUSTER = 8
NUM_CORES = NUM_CLUSTERS * CORES_PER_CLUSTER
NUM_MONITORS = 2 * NUM_CORES
LEGS_MAX = 255
CODE_MAX = 255
COUNT_MAX = (1 << 32) - 1

BYPASS, REGULATE, RAMP = 0, 1, 2
MODE_NAMES = ["Bypass", "Regulate", "Ramp"]

FAR_BELOW, BELOW, IN_BAND, ABOVE, FAR_ABOVE = 0b0000, 0b0001, 0b0011, 0b0111, 0b1111
THERMOMETER = (FAR_BELOW, BELOW, IN_BAND, ABOVE, FAR_ABOVE)


@dataclass
class Settings:
    """LDO_CTRL, LDO_LIMIT, LDO_TARGET and LDO_LOOP of one cluster."""

    enable: int = 0
    mask: int = 0xFF
    limit: int = 0
    lower: int = 0
    upper: int = 255
    coarse: int = 4
    ramp: int = 8
    floor: int = 32
    holdoff: int = 4

    def pack(self) -> int:
        """Layout of ldo_cluster_t, enable in the top bit."""
        word = self.enable
        for value, width in ((self.mask, 8), (self.limit, 4), (self.lower, 8), (self.upper, 8),
                             (self.coarse, 4), (self.ramp, 8), (self.floor, 8), (self.holdoff, 8)):
            word = (word << width) | (value & ((1 << width) - 1))
        return word

    def copy(self) -> "Settings":
        return Settings(**vars(self))


SETTINGS_W = 57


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


@dataclass
class Core:
    cmp: int = IN_BAND
    count: int = LEGS_MAX
    mode: int = BYPASS
    u: int = 0
    vref: int = 0
    holdoff: int = 0
    warned: int = 0
    fault: int = 0
    code: int = CODE_MAX
    minimum: int = CODE_MAX


@dataclass
class Cluster:
    rlow: int = 0
    copy: Settings = field(default_factory=Settings)
    bypass: int = 1
    counts: list[int] = field(default_factory=lambda: [0] * 5)


# index of each count in Cluster.counts and in the status word
LOWERED, RAISED, BACKOFFS, TRANSFERS, DROPOUT = range(5)
COUNT_NAMES = ["lowered", "raised", "backoffs", "transfers", "dropout"]


@dataclass
class Events:
    """What one core did in one cycle, for the directed tests."""

    rise: bool = False
    fall: bool = False
    zero: bool = False
    d: int = 0
    bad: bool = False
    dropout: bool = False


def zone_step(code: int, coarse: int) -> int:
    return {FAR_BELOW: coarse, BELOW: 1, IN_BAND: 0, ABOVE: -1, FAR_ABOVE: -coarse}.get(code, coarse)


class LdoModel:
    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.cores = [Core() for _ in range(NUM_CORES)]
        self.clusters = [Cluster() for _ in range(NUM_CLUSTERS)]
        self.fault_event = 0
        self.events = [Events() for _ in range(NUM_CORES)]

    # ---- Outputs --------------------------------------------------------------

    def transfer_ok(self, now: Inputs) -> list[int]:
        """Combinational from the state and ENABLE of the same cycle."""
        result = []
        for c, cluster in enumerate(self.clusters):
            ok = now.settings[c].enable == 1
            for k in range(c * CORES_PER_CLUSTER, (c + 1) * CORES_PER_CLUSTER):
                core = self.cores[k]
                m = min(core.minimum, core.code)
                ok = ok and core.u >= 1 and m >= cluster.copy.lower
            result.append(int(ok))
        return result

    def regulating(self) -> list[int]:
        return [int(core.mode == REGULATE) for core in self.cores]

    # ---- Cycle ----------------------------------------------------------------

    def step(self, now: Inputs) -> None:
        """Apply the edge that ends the cycle with inputs now."""
        fault_event = 0
        for c, cluster in enumerate(self.clusters):
            cfg = now.settings[c]
            copy = cluster.copy
            window = now.window[c]
            R = now.vid_low[c]
            d = cluster.rlow - R if cluster.rlow > R else 0
            adds = [0] * 5
            all_bypass = True
            for j in range(CORES_PER_CLUSTER):
                k = c * CORES_PER_CLUSTER + j
                core = self.cores[k]
                W = now.warning[2 * k] | now.warning[2 * k + 1]
                edge = W and not core.warned
                X = now.emergency[k] == 1
                selected = cfg.enable and (cfg.mask >> j) & 1
                en = selected and not core.fault
                m = min(core.minimum, core.code)
                thermo = core.cmp in THERMOMETER
                bad = selected and not thermo
                zero = (not en) or now.hold[c] or X or edge

                rise = (window.last and m > copy.upper and core.u < cfg.limit and R >= core.u + 1
                        and core.holdoff == 0 and not window.lower and core.mode != RAMP)
                fall = window.last and m < copy.lower and core.u > 0
                if zero:
                    uw = 0
                elif fall:
                    uw = core.u - 1
                elif rise:
                    uw = core.u + 1
                else:
                    uw = core.u
                u_next = max(0, uw - d)

                if not en:
                    holdoff = 0
                elif X or edge:
                    holdoff = copy.holdoff
                elif window.last:
                    holdoff = max(0, core.holdoff - 1)
                else:
                    holdoff = core.holdoff

                step = zone_step(core.cmp, copy.coarse)
                if X:
                    count, mode = LEGS_MAX, BYPASS
                elif core.mode == BYPASS:
                    count, mode = LEGS_MAX, REGULATE if u_next >= 1 else BYPASS
                elif core.mode == REGULATE and u_next >= 1:
                    count, mode = min(LEGS_MAX, max(copy.floor, core.count + step)), REGULATE
                else:
                    count = min(LEGS_MAX, core.count + copy.ramp)
                    mode = BYPASS if count == LEGS_MAX else RAMP

                if bad:
                    fault = 1
                elif now.fault_clear[k]:
                    fault = 0
                else:
                    fault = core.fault
                if bad and (not core.fault or now.fault_clear[k]):
                    fault_event = 1

                dropout = (core.mode == REGULATE and core.count == LEGS_MAX
                           and core.cmp not in (IN_BAND, ABOVE, FAR_ABOVE))
                adds[LOWERED] += int(bool(rise and not zero and not fall))
                adds[RAISED] += int(bool(fall and not zero))
                adds[BACKOFFS] += int(bool(en and (edge or (X and core.mode != BYPASS))))
                adds[DROPOUT] = max(adds[DROPOUT], int(dropout))
                self.events[k] = Events(bool(rise), bool(fall), bool(zero), d, bool(bad), dropout)

                if window.restart:
                    minimum = CODE_MAX
                elif window.take:
                    minimum = m
                else:
                    minimum = core.minimum

                core.cmp = now.cmp[k]
                core.code = now.core_min[k]
                core.warned = W
                core.minimum = minimum
                core.count = count
                core.mode = mode
                core.u = u_next
                core.vref = max(0, R - u_next)
                core.holdoff = holdoff
                core.fault = fault
                all_bypass = all_bypass and mode == BYPASS

            adds[TRANSFERS] = window.transfer
            for index in range(5):
                if now.clear[c]:
                    cluster.counts[index] = adds[index]
                else:
                    cluster.counts[index] = min(COUNT_MAX, cluster.counts[index] + adds[index])
            cluster.bypass = int(all_bypass)
            if window.restart:
                cluster.copy = cfg.copy()
            cluster.rlow = R
        self.fault_event = fault_event
