# =============================================================================
# ldo.py : per-core digital LDO plant on the cluster rails
# =============================================================================

from __future__ import annotations

import math
from dataclasses import dataclass

CORES = 64
CORES_PER_CLUSTER = 8
CLUSTERS = 8
LEGS = 255

CYCLE_S = 2.5e-9
VID_BASE_V = 0.45
VID_STEP_V = 0.005

# bench regulator
CORE_CAPACITANCE_F = 20e-9
FULL_DROP_V        = 0.020
NEAR_V             = 0.005
FAR_V              = 0.020

# core load, one eighth of the cluster figures of the rail plant
IDLE_AMPS      = 0.75
AMPS_PER_SLOT  = 0.2
FULL_SLOTS     = 15

# comparator zones and the count steps that the specification gives them
FAR_BELOW  = 0b0000
BELOW      = 0b0001
IN_BAND    = 0b0011
ABOVE      = 0b0111
FAR_ABOVE  = 0b1111
THERMOMETER = (FAR_BELOW, BELOW, IN_BAND, ABOVE, FAR_ABOVE)

COARSE = 4
RAMP   = 8
FLOOR  = 32


def vid_volts(vid: float) -> float:
    return VID_BASE_V + VID_STEP_V * vid


def volts_vid(volts: float) -> float:
    return (volts - VID_BASE_V) / VID_STEP_V


def comparator_code(supply_v: float, reference_v: float, near_v: float = NEAR_V, far_v: float = FAR_V) -> int:
    """Thermometer code: bit i is 1 when the supply is above comparator i."""
    levels = (reference_v - far_v, reference_v - near_v, reference_v + near_v, reference_v + far_v)
    return sum(1 << i for i, level in enumerate(levels) if supply_v > level)


def count_step(code: int, coarse: int = COARSE) -> int:
    """Count step of one comparator code in regulation."""
    return {FAR_BELOW: coarse, BELOW: 1, IN_BAND: 0, ABOVE: -1, FAR_ABOVE: -coarse}.get(code, coarse)


# =============================================================================
# One regulator
# =============================================================================


@dataclass
class CoreCycle:
    """Supply at the end of a cycle, its lowest point in the cycle and the mean rail current."""

    supply_v: float
    lowest_v: float
    amps: float


class CoreRegulator:
    """Legs from the rail into the core capacitance, with a load that scales with voltage and clock.

    The load is a conductance, so that its current follows the supply as a
    switched capacitance does (I = C V f). With the legs and the load both
    conductances, one cycle at a held rail voltage and leg count is an
    exact exponential step. Its time constant is below a nanosecond for
    every count above a few legs, so the supply is close to its static value
    by the end of each cycle.
    """

    def __init__(self, reference_v: float, reference_divider: int, capacitance_f: float = CORE_CAPACITANCE_F,
                 full_drop_v: float = FULL_DROP_V) -> None:
        self.reference_v = reference_v
        self.reference_divider = max(1, reference_divider)
        self.capacitance = capacitance_f
        self.full_amps = IDLE_AMPS + AMPS_PER_SLOT * FULL_SLOTS
        self.leg_siemens = self.full_amps / full_drop_v / LEGS
        self.supply_v = reference_v

    def load_siemens(self, slots: float, divider: int) -> float:
        amps = IDLE_AMPS + AMPS_PER_SLOT * slots
        return amps / self.reference_v * divider / self.reference_divider

    def static_supply(self, rail_v: float, legs: int, load_siemens: float) -> float:
        drive = legs * self.leg_siemens
        return rail_v * drive / (drive + load_siemens) if drive + load_siemens > 0 else 0.0

    def step(self, rail_v: float, legs: int, slots: float, divider: int) -> CoreCycle:
        drive = legs * self.leg_siemens
        load = self.load_siemens(slots, divider)
        total = drive + load
        start = self.supply_v
        if total <= 0.0:
            return CoreCycle(start, start, 0.0)
        target = rail_v * drive / total
        rate = total / self.capacitance
        decay = math.exp(-rate * CYCLE_S)
        end = target + (start - target) * decay
        mean = target + (start - target) * (1.0 - decay) / (rate * CYCLE_S)
        self.supply_v = end
        return CoreCycle(end, min(start, end), drive * (rail_v - mean))


# =============================================================================
# Fast loop of the specification, for plant-alone runs and predictions
# =============================================================================


class FastLoop:
    """Count of one regulating core from its comparator codes, two edges from pin to legs.

    Only the regulation and ramp rules are kept, with u held. It is used to
    settle the plant without the controller and to derive the bench's
    bounds, never to check the controller.
    """

    def __init__(self, coarse: int = COARSE, floor: int = FLOOR, ramp: int = RAMP) -> None:
        self.coarse, self.floor, self.ramp = coarse, floor, ramp
        self.count = LEGS
        self.flop = IN_BAND

    def step(self, code: int, regulating: bool = True) -> int:
        if regulating:
            self.count = min(LEGS, max(self.floor, self.count + count_step(self.flop, self.coarse)))
        else:
            self.count = min(LEGS, self.count + self.ramp)
        self.flop = code
        return self.count


def settle(regulator: CoreRegulator, rail_v: float, reference_v: float, slots: float, divider: int,
           cycles: int = 2000, loop: FastLoop | None = None) -> tuple[FastLoop, list[float]]:
    """Run a regulating core from bypass at a held rail and load; returns the loop and the supplies."""
    loop = loop or FastLoop()
    supplies = []
    for _ in range(cycles):
        cycle = regulator.step(rail_v, loop.count, slots, divider)
        supplies.append(cycle.supply_v)
        loop.step(comparator_code(cycle.supply_v, reference_v))
    return loop, supplies


def step_undershoot_bound(regulator: CoreRegulator, rail_low_v: float, reference_v: float, idle_count: int,
                          full_slots: float, divider: int, coarse: int = COARSE) -> tuple[float, int]:
    """Deepest fall below the reference after an idle-to-full load step, and the cycles to the band.

    The supply reaches its static value within the cycle of the step. The
    count of that cycle and of the next is the idle count, because the code
    takes two edges to reach the legs, so the deepest point is the static
    supply at the idle count and full load on the lowest rail. From there
    the count rises by COARSE per cycle while the supply is more than the
    far threshold below the reference and by one per cycle while it is
    between the far and near thresholds, which bounds the recovery.
    """
    load = regulator.load_siemens(full_slots, divider)
    deepest = regulator.static_supply(rail_low_v, idle_count, load)
    count = idle_count
    cycles = 2
    while True:
        supply = regulator.static_supply(rail_low_v, count, load)
        code = comparator_code(supply, reference_v)
        if code not in (FAR_BELOW, BELOW) or count >= LEGS:
            break
        count = min(LEGS, count + count_step(code, coarse))
        cycles += 1
    return reference_v - deepest, cycles


# =============================================================================
# Every core on its cluster rail
# =============================================================================


class LdoPlant:
    """The 64 regulators, their comparators and the rail current of each cluster.

    step() takes the rail voltage of every cluster and the controller's leg
    counts and references of this cycle, and returns the comparator codes to
    drive for the edge that ends the cycle and every core's supply.
    """

    def __init__(self, reference_v: list[float], reference_divider: list[int], near_v: float = NEAR_V,
                 far_v: float = FAR_V) -> None:
        self.cores = [CoreRegulator(reference_v[k // CORES_PER_CLUSTER], reference_divider[k // CORES_PER_CLUSTER])
                      for k in range(CORES)]
        self.near_v, self.far_v = near_v, far_v
        self.codes = [IN_BAND] * CORES
        self.supply_v = [core.supply_v for core in self.cores]
        self.lowest_v = list(self.supply_v)
        self.cluster_amps = [0.0] * CLUSTERS

    def start(self, rail_v: list[float], slots: list[float], dividers: list[int]) -> None:
        """Every core in bypass at its static supply, as after a long idle."""
        for k, core in enumerate(self.cores):
            c = k // CORES_PER_CLUSTER
            core.supply_v = core.static_supply(rail_v[c], LEGS, core.load_siemens(slots[k], dividers[c]))
            self.supply_v[k] = core.supply_v

    def step(self, rail_v: list[float], legs: list[int], vref: list[int], slots: list[float],
             dividers: list[int]) -> list[int]:
        amps = [0.0] * CLUSTERS
        for k, core in enumerate(self.cores):
            c = k // CORES_PER_CLUSTER
            cycle = core.step(rail_v[c], legs[k], slots[k], dividers[c])
            self.supply_v[k] = cycle.supply_v
            self.lowest_v[k] = cycle.lowest_v
            amps[c] += cycle.amps
            self.codes[k] = comparator_code(cycle.supply_v, vid_volts(vref[k]), self.near_v, self.far_v)
        self.cluster_amps = amps
        return self.codes

    def packed_codes(self) -> int:
        return sum((code & 0xF) << (4 * k) for k, code in enumerate(self.codes))

    def supply_vid(self, core: int) -> float:
        return volts_vid(self.supply_v[core])
