# =============================================================================
# margin.py : timing-margin model and rail droop plant of the clusters
# =============================================================================

from __future__ import annotations

import math
import random
from dataclasses import dataclass, field

import numpy as np
from scipy.linalg import expm

CLUSTERS = 8
MONITORS_PER_CLUSTER = 16
CORES_PER_CLUSTER = 8
STEP_MV = 5.0
CODE_MAX = 255

# monitor response
CODE_AT_CRITICAL = 60
CODES_PER_STEP   = 4
SPREAD_MAX       = 6
NOISE            = 1
NOISE_PERIOD     = 997

# thresholds and targets a real setting puts around that response
WARNING_CODE   = 90
EMERGENCY_CODE = 70
LOWER_TARGET   = 110
UPPER_TARGET   = 118

# margin in VID steps of the slowest cluster at the hot corner and the reference entry
GUARD_STEPS      = 20
HOT_CORNER_C     = 100.0
DEGREES_PER_STEP = 8.0
REFERENCE_ENTRY  = 20
ENTRIES_PER_STEP = 2

# rail plant, the cluster stage of the di/dt bench
CYCLE_S           = 2.5e-9
RESONANCE_CYCLES  = 20
IMPEDANCE_OHM     = 3e-3
QUALITY           = 3.0
IDLE_AMPS         = 6.0
AMPS_PER_SLOT     = 0.2
HINT_LEAD         = 4


def spread(monitor: int) -> int:
    """Fixed offset of one monitor above the cluster's weakest path, 0 to SPREAD_MAX codes."""
    return (5 * monitor) % (SPREAD_MAX + 1)


def core_offset(core: int) -> int:
    """Lower monitor spread of a core's two monitors, so the codes above the core's own weakest path."""
    return min(spread(2 * core), spread(2 * core + 1))


def core_spread_steps(rank_step: float = 1.0, cores: int = CORES_PER_CLUSTER) -> list[float]:
    """Extra margin of each core over the weakest core of its cluster, in VID steps.

    Core 0 of each cluster is the weakest, and the others follow in a
    scattered order of ranks, rank_step apart, so no two cores tie.
    """
    return [rank_step * ((3 * j) % cores) for j in range(cores)]


def process_spread(clusters: int = CLUSTERS, full_range: int = 31) -> list[int]:
    """Extra margin of each cluster in VID steps, evenly over the full trim range."""
    return [round(full_range * c / (clusters - 1)) for c in range(clusters)]


@dataclass
class MarginSettings:
    process: list[int] = field(default_factory=process_spread)
    guard: int = GUARD_STEPS
    temperature: list[float] = field(default_factory=lambda: [HOT_CORNER_C] * CLUSTERS)
    noise: int = NOISE
    # per core of a cluster, the same in every cluster; zeros leave the cluster model unchanged
    core_spread: list[float] = field(default_factory=lambda: [0.0] * CORES_PER_CLUSTER)


# =============================================================================
# Margin of one cluster
# =============================================================================


class MarginModel:
    """Monitor codes of every cluster from its rail, entry, temperature and droop.

    The code of monitor m falls by CODES_PER_STEP per VID step that the rail
    (less its droop) lies below the cluster's critical VID, and reads
    CODE_AT_CRITICAL plus the monitor's spread at that VID. The critical VID
    sits the cluster's margin below the table VID of the entry in force.
    Core k carries monitors 2k and 2k+1, and its critical VID sits a further
    core spread below the cluster's. With LDOs the monitors of each core read
    that core's own supply (drive_cores).
    """

    def __init__(self, tables: dict[int, list], settings: MarginSettings | None = None, seed: int = 1) -> None:
        self.tables = tables
        self.settings = settings or MarginSettings()
        generator = random.Random(seed * 7919 + 3)
        amplitude = self.settings.noise
        self.noise = [[generator.randint(-amplitude, amplitude) for _ in range(CLUSTERS * MONITORS_PER_CLUSTER)]
                      for _ in range(NOISE_PERIOD)]
        self.droop_mv = [0.0] * CLUSTERS
        self._keys: list[tuple | None] = [None] * CLUSTERS
        self._entries: dict[tuple[int, int], int] = {}
        self._base: list[list[float]] = [[] for _ in range(CLUSTERS)]

    # ---- closed form ---------------------------------------------------------

    def entry_of(self, cluster: int, divider: int) -> int:
        """Entry whose frequency is applied: the highest row at or below the divider, else entry 0."""
        key = (cluster, divider)
        if key not in self._entries:
            entry = 0
            for index, row in enumerate(self.tables[cluster]):
                if row.divider <= divider:
                    entry = index
            self._entries[key] = entry
        return self._entries[key]

    def margin_steps(self, cluster: int, entry: int, temperature: float | None = None) -> float:
        """VID steps between the table VID of the entry and the cluster's critical VID."""
        if temperature is None:
            temperature = self.settings.temperature[cluster]
        return (self.settings.guard + self.settings.process[cluster]
                + (REFERENCE_ENTRY - entry) / ENTRIES_PER_STEP
                + (HOT_CORNER_C - temperature) / DEGREES_PER_STEP)

    def critical_vid(self, cluster: int, entry: int, temperature: float | None = None) -> float:
        return self.tables[cluster][entry].vid - self.margin_steps(cluster, entry, temperature)

    def code(self, monitor: int, rail_vid: float, entry: int, noise: int = 0) -> int:
        cluster = monitor // MONITORS_PER_CLUSTER
        distance = rail_vid - self.droop_mv[cluster] / STEP_MV - self.critical_vid(cluster, entry)
        distance += self.settings.core_spread[(monitor % MONITORS_PER_CLUSTER) // 2]
        value = CODE_AT_CRITICAL + CODES_PER_STEP * distance + spread(monitor) + noise
        return min(CODE_MAX, max(0, math.floor(value + 0.5)))

    def settled_minimum(self, cluster: int, entry: int, trim: int, temperature: float | None = None) -> int:
        """Lowest code of the cluster over a window with the rail settled at VID_e - t and no droop."""
        distance = trim_distance(self.margin_steps(cluster, entry, temperature), trim)
        value = CODE_AT_CRITICAL + CODES_PER_STEP * distance - self.settings.noise
        return min(CODE_MAX, max(0, math.floor(value + 0.5)))

    def predicted_trim(self, cluster: int, entry: int, limit: int, lower: int = LOWER_TARGET,
                       upper: int = UPPER_TARGET, temperature: float | None = None) -> int:
        """Trim at which the loop rests: the first t whose window minimum is at or below the upper target.

        Windows above the upper target lower the rail by one step each, so t
        stops at the first value whose minimum no longer exceeds it, or at L.
        A minimum below the lower target already at t = 0 leaves t at 0.
        """
        table_vid = self.tables[cluster][entry].vid
        for trim in range(min(limit, table_vid) + 1):
            if self.settled_minimum(cluster, entry, trim, temperature) <= upper:
                return trim
        return min(limit, table_vid)

    def trim_from_above(self, cluster: int, entry: int, start: int, lower: int = LOWER_TARGET,
                        temperature: float | None = None) -> int:
        """Trim at which a loop lowering t from start rests: the first t whose minimum is at or above LOWER."""
        for trim in range(start, -1, -1):
            if self.settled_minimum(cluster, entry, trim, temperature) >= lower:
                return trim
        return 0

    # ---- per core ----------------------------------------------------------------

    def core_margin_steps(self, core: int, entry: int, temperature: float | None = None) -> float:
        cluster = core // CORES_PER_CLUSTER
        return self.margin_steps(cluster, entry, temperature) + self.settings.core_spread[core % CORES_PER_CLUSTER]

    def core_critical_vid(self, core: int, entry: int, temperature: float | None = None) -> float:
        cluster = core // CORES_PER_CLUSTER
        return self.tables[cluster][entry].vid - self.core_margin_steps(core, entry, temperature)

    def core_settled_minimum(self, core: int, entry: int, below: float, temperature: float | None = None) -> int:
        """Lowest code of a core over a window with its supply settled below steps under the table VID."""
        value = (CODE_AT_CRITICAL + CODES_PER_STEP * (self.core_margin_steps(core, entry, temperature) - below)
                 + core_offset(core) - self.settings.noise)
        return min(CODE_MAX, max(0, math.floor(value + 0.5)))

    def predicted_core_depth(self, core: int, entry: int, deepest: int, below, upper: int = UPPER_TARGET,
                             temperature: float | None = None) -> int:
        """Total trim t + u at which a core rests: the first depth whose window minimum is at or below UPPER.

        below(depth) gives the lowest supply over a window, in steps under
        the table VID, for a core held at that depth, so the bypass drop and
        the position in the comparator band enter the prediction.
        """
        for depth in range(deepest + 1):
            if self.core_settled_minimum(core, entry, below(depth), temperature) <= upper:
                return depth
        return deepest

    # ---- per cycle -------------------------------------------------------------

    def drive_cores(self, cycle: int, codes: list[int], supply_vids: list[float], dividers: list[int]) -> None:
        """Codes of every monitor from its own core's supply, in VID steps.

        The supply already holds the rail and its droop, so droop_mv is not
        used here.
        """
        noise = self.noise[cycle % NOISE_PERIOD]
        spreads = self.settings.core_spread
        for cluster in range(CLUSTERS):
            critical = self.critical_vid(cluster, self.entry_of(cluster, dividers[cluster]))
            first = CORES_PER_CLUSTER * cluster
            for core in range(first, first + CORES_PER_CLUSTER):
                base = CODE_AT_CRITICAL + CODES_PER_STEP * (supply_vids[core] - critical + spreads[core - first])
                for monitor in (2 * core, 2 * core + 1):
                    value = math.floor(base + spread(monitor) + noise[monitor] + 0.5)
                    codes[monitor] = CODE_MAX if value > CODE_MAX else (0 if value < 0 else value)

    def drive(self, cycle: int, codes: list[int], rail_vids: list[float], dividers: list[int]) -> None:
        """Codes of every cluster monitor for the rails and dividers of this cycle."""
        noise = self.noise[cycle % NOISE_PERIOD]
        for cluster in range(CLUSTERS):
            entry = self.entry_of(cluster, dividers[cluster])
            key = (rail_vids[cluster], entry, self.droop_mv[cluster], self.settings.temperature[cluster])
            if self._keys[cluster] != key:
                self._keys[cluster] = key
                distance = rail_vids[cluster] - self.droop_mv[cluster] / STEP_MV - self.critical_vid(cluster, entry)
                first = MONITORS_PER_CLUSTER * cluster
                spreads = self.settings.core_spread
                self._base[cluster] = [CODE_AT_CRITICAL + CODES_PER_STEP * (distance + spreads[(monitor - first) // 2])
                                       + spread(monitor) for monitor in range(first, first + MONITORS_PER_CLUSTER)]
            first = MONITORS_PER_CLUSTER * cluster
            for index, base in enumerate(self._base[cluster]):
                value = math.floor(base + noise[first + index] + 0.5)
                codes[first + index] = CODE_MAX if value > CODE_MAX else (0 if value < 0 else value)


def trim_distance(margin: float, trim: int) -> float:
    return margin - trim


# =============================================================================
# Rail droop plant
# =============================================================================


class RailPlant:
    """Series R and L from the regulator into the die capacitance of each cluster.

    The state is the drop across R and L and the inductor current, and one
    controller cycle is one exact step of the linear system with the load
    current held over the cycle. The droop is the drop beyond the idle
    steady state, so a cluster at idle reads zero.
    """

    def __init__(self, resonance_cycles: float = RESONANCE_CYCLES, impedance: float = IMPEDANCE_OHM,
                 quality: float = QUALITY) -> None:
        omega = 2 * math.pi / (resonance_cycles * CYCLE_S)
        self.inductance = impedance / omega
        self.capacitance = 1 / (impedance * omega)
        self.resistance = impedance / quality
        system = np.array([[0.0, -1.0 / self.capacitance],
                           [1.0 / self.inductance, -self.resistance / self.inductance]])
        drive = np.array([1.0 / self.capacitance, 0.0])
        self.step_matrix = expm(system * CYCLE_S)
        self.drive_vector = np.linalg.solve(system, (self.step_matrix - np.eye(2)) @ drive)
        self.state = [np.array([self.resistance * IDLE_AMPS, IDLE_AMPS]) for _ in range(CLUSTERS)]
        self.deepest_mv = [0.0] * CLUSTERS

    def current(self, wanted_slots: float) -> float:
        return IDLE_AMPS + AMPS_PER_SLOT * wanted_slots

    def step(self, cluster: int, amps: float) -> float:
        """Advance one cycle at the given load; returns the droop in mV."""
        state = self.step_matrix @ self.state[cluster] + self.drive_vector * amps
        self.state[cluster] = state
        droop = 1000.0 * (state[0] - self.resistance * IDLE_AMPS)
        self.deepest_mv[cluster] = max(self.deepest_mv[cluster], droop)
        return droop


def let_through(wanted: int, throttle: int, skip: int) -> float:
    """Issue slots a core uses: the wanted issue scaled by throttle and skip."""
    return wanted * (8 - throttle) / 8 * (16 - skip) / 16
