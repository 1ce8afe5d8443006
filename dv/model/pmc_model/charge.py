# =============================================================================
# charge.py : charged supply of pmc_ldo and its interval means
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass

from .ldo import (ABOVE, BELOW, CORES, FAR_ABOVE, FAR_BELOW, FAR_STEPS, IN_BAND, NEAR_STEPS, REGULATE,
                  ChargeView, LdoInputs, LdoModel)

CHARGE_SHIFT = 47

# charged level of each comparator zone in VID steps from the reference: the
# middle of the band, the upper edge of the other bounded zones
ZONE_EDGE = {
    FAR_BELOW: -FAR_STEPS,
    BELOW:     -NEAR_STEPS,
    IN_BAND:   0,
    ABOVE:     FAR_STEPS,
}

# largest over-charge in steps of a cycle charged at the level of a bounded zone
ZONE_BOUND = {
    BELOW:   FAR_STEPS - NEAR_STEPS,
    IN_BAND: NEAR_STEPS,
    ABOVE:   FAR_STEPS - NEAR_STEPS,
}

# largest under-charge in steps; only the band is charged below its upper edge
ZONE_UNDER = {
    BELOW:   0,
    IN_BAND: NEAR_STEPS,
    ABOVE:   0,
}


# =============================================================================
# Charge of one cycle
# =============================================================================


def charged_at_rail(view: ChargeView) -> bool:
    """Cycles whose zone is unbounded above, or that the rule charges at R anyway."""
    return (view.mode != REGULATE or view.held or view.dropout or not view.thermo or view.cmp == FAR_ABOVE
            or (view.count == view.floor and view.cmp == ABOVE))


def charged_code(view: ChargeView) -> int:
    """Charge formed in a cycle from that cycle's registers, R and B."""
    high = view.rail if charged_at_rail(view) else view.vref + ZONE_EDGE[view.cmp]
    return max(0, min(view.rail, high))


def mean_code(total: int, factor: int) -> int:
    """vk = (SC * Q + 2^46) >> 47."""
    return (total * factor + (1 << (CHARGE_SHIFT - 1))) >> CHARGE_SHIFT


# =============================================================================
# pmc_ldo with the charge register
# =============================================================================


class ChargedLdoModel(LdoModel):
    """pmc_ldo of ldo.py with the registered charge of core_o per core."""

    def reset(self) -> None:
        super().reset()
        self.charge = [0] * CORES
        self.next_charge: list[int] | None = None

    def regulating(self) -> list[bool]:
        return [core.mode == REGULATE for core in self.cores]

    def evaluate(self, inputs: LdoInputs) -> list:
        steps = super().evaluate(inputs)
        self.next_charge = [charged_code(view) for view in self.charge_views]
        return steps

    def step(self, inputs: LdoInputs) -> list:
        if self.pending is None or self.next_charge is None:
            self.evaluate(inputs)
        next_charge = self.next_charge
        steps = super().step(inputs)
        self.charge = next_charge
        self.next_charge = None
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
