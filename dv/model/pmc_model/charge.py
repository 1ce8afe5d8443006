# =============================================================================
# charge.py : charged supply of pmc_ldo and its interval means
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass

from .ldo import (ABOVE, BELOW, BYPASS, CORES, CORES_PER_CLUSTER, FAR_ABOVE, FAR_BELOW, FAR_STEPS, IN_BAND,
                  LEGS_MAX, NEAR_STEPS, REGULATE, THERMOMETER, LdoInputs, LdoModel, split_name)

PARITIES       = 2
HINT_DEPTH     = 4
CHARGE_SHIFT   = 47
BOOST_RESET    = 0x2004_0200

# upper edge of each comparator zone in VID steps from the reference
ZONE_EDGE = {
    FAR_BELOW: -FAR_STEPS,
    BELOW:     -NEAR_STEPS,
    IN_BAND:   NEAR_STEPS,
    ABOVE:     FAR_STEPS,
}

# largest over-charge in steps of a cycle that stays in one bounded zone
ZONE_BOUND = {
    BELOW:   FAR_STEPS - NEAR_STEPS,
    IN_BAND: 2 * NEAR_STEPS,
    ABOVE:   FAR_STEPS - NEAR_STEPS,
}


# =============================================================================
# Charge of one cycle
# =============================================================================


def in_dropout(mode: int, count: int, cmp: int) -> bool:
    return mode == REGULATE and count == LEGS_MAX and (cmp in (FAR_BELOW, BELOW) or cmp not in THERMOMETER)


def charged_code(mode: int, count: int, floor: int, cmp: int, vref: int, rail_low: int, boosted: bool) -> int:
    """Charge formed in a cycle from that cycle's registers; boosted is B or a running hold."""
    open_above = (mode != REGULATE or boosted or in_dropout(mode, count, cmp) or cmp not in THERMOMETER
                  or cmp == FAR_ABOVE or (count == floor and cmp == ABOVE))
    high = rail_low if open_above else vref + ZONE_EDGE[cmp]
    return max(0, min(rail_low, high))


def mean_code(total: int, factor: int) -> int:
    """vk = (SC * Q + 2^46) >> 47."""
    return (total * factor + (1 << (CHARGE_SHIFT - 1))) >> CHARGE_SHIFT


# =============================================================================
# pmc_ldo with the boost and the charge register
# =============================================================================


@dataclass
class BoostSettings:
    enable: bool = False
    window: int = 2
    threshold: int = 4
    hold: int = 32

    @classmethod
    def decode(cls, word: int) -> "BoostSettings":
        return cls(bool(word & 1), (word >> 8) & 0x7, (word >> 16) & 0xF, (word >> 24) & 0xFF)


class ChargedLdoModel(LdoModel):
    """pmc_ldo of ldo.py with the boost, the boost hold and the registered charge per core.

    evaluate() takes the captured hint of every core in the cycle as well.
    Boosted cycles change the count and mode of the fast loop, so the steps
    of the plain model are corrected here before the edge.
    """

    def reset(self) -> None:
        super().reset()
        self.boost = [BoostSettings() for _ in range(self.CLUSTERS)]
        self.past = [[0] * HINT_DEPTH for _ in range(CORES)]
        self.hold = [0] * CORES
        self.charge = [0] * CORES
        self.boosted = [False] * CORES
        self.next_hold: list[int] | None = None
        self.next_charge: list[int] | None = None
        self.boost_cycles = 0

    CLUSTERS = CORES // CORES_PER_CLUSTER

    def set_register(self, name: str, data: int) -> None:
        kind, cluster = split_name(name)
        if kind == "LDO_BOOST":
            self.boost[cluster] = BoostSettings.decode(data)
            return
        super().set_register(name, data)

    def regulating(self) -> list[bool]:
        return [core.mode == REGULATE for core in self.cores]

    def evaluate(self, inputs: LdoInputs, hints: list[int] | None = None) -> list:
        steps = super().evaluate(inputs)
        hints = hints if hints is not None else [0] * CORES
        self.next_hold, self.next_charge = [], []
        for k, (state, s) in enumerate(zip(self.cores, steps)):
            c = k // CORES_PER_CLUSTER
            boost = self.boost[c]
            rise = hints[k] - self.past[k][boost.window - 1]
            b = boost.enable and s.enabled and rise >= boost.threshold
            self.boosted[k] = b
            hold = self.hold[k]

            # count and mode with the boost, the emergency and bypass rules unchanged
            if not s.emergency and state.mode != BYPASS:
                if state.mode == REGULATE and s.trim >= 1:
                    if b or hold > 0:
                        s.count, s.mode = LEGS_MAX, REGULATE
                elif b:
                    s.count, s.mode = LEGS_MAX, BYPASS

            if s.emergency or s.mode != REGULATE:
                next_hold = 0
            elif b:
                next_hold = boost.hold
            else:
                next_hold = max(0, hold - 1)
            self.next_hold.append(next_hold)

            floor = self.clusters[c].copy.floor
            self.next_charge.append(charged_code(state.mode, state.count, floor, state.cmp, state.vref,
                                                 inputs.vid_low[c], b or hold > 0))
        self.pending = steps
        return steps

    def step(self, inputs: LdoInputs, hints: list[int] | None = None) -> list:
        if self.pending is None or self.next_charge is None:
            self.evaluate(inputs, hints)
        hints = hints if hints is not None else [0] * CORES
        self.boost_cycles += sum(self.boosted)
        next_hold, next_charge = self.next_hold, self.next_charge
        steps = super().step(inputs)
        self.hold, self.charge = next_hold, next_charge
        self.next_hold = self.next_charge = None
        for k in range(CORES):
            self.past[k] = [hints[k] & 0xF] + self.past[k][:HINT_DEPTH - 1]
        return steps


# =============================================================================
# Sums, flags and means per interval
# =============================================================================


@dataclass
class ClosedCharges:
    """Flags and charge sums of one interval, and its mean codes."""

    interval: int
    boundary: int
    flags: list[bool]
    sums: list[int]
    codes: list[int]


class ChargeSums:
    """SC and G of pmc_pwe over the intervals.

    The charge seen in cycle t belongs to the interval of cycle t - 1 and the
    regulating flag seen in cycle t to the interval of cycle t, so an interval
    with boundary b closes its flags at b and its sums at b + 1.
    """

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.flags = [False] * CORES
        self.sums = [0] * CORES
        self.waiting: tuple[int, int, int, list[bool]] | None = None
        self.cycle = 0

    def step(self, regulating: list[bool], charges: list[int], boundary: bool, interval: int,
             factor: int) -> ClosedCharges | None:
        """One cycle of inputs; returns an interval once its last charge is in."""
        t = self.cycle
        self.cycle = t + 1
        closed = None

        # the charge seen in cycle 0 describes no cycle of an interval
        if t > 0:
            self.sums = [total + charge for total, charge in zip(self.sums, charges)]
        if self.waiting is not None:
            number, end, q, flags = self.waiting
            closed = ClosedCharges(number, end, flags, self.sums,
                                   [mean_code(total, q) for total in self.sums])
            self.sums = [0] * CORES
            self.waiting = None

        self.flags = [old or new for old, new in zip(self.flags, regulating)]
        if boundary:
            self.waiting = (interval, t, factor, self.flags)
            self.flags = [False] * CORES
        return closed
