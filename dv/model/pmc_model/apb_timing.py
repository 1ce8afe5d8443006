# =============================================================================
# apb_timing.py : completion rules of the APB register slave
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass

import regmap

from . import BY_OFFSET

TABLE_WAIT_MAX      = regmap.PMC_TABLE_WAIT_MAX
REGISTER_READ_WAITS = 1
TABLE_BUS           = frozenset(("monitor", "sensor", "coef", "pstate"))

# a table-bus unit answers with ready in cycle R, at A at the earliest
TABLE_BUS_WAITS_MIN = 1


@dataclass(frozen=True)
class Waits:
    """Allowed wait states, counted from the master's first access-phase cycle."""

    low: int
    high: int

    def allows(self, waits: int) -> bool:
        return self.low <= waits <= self.high

    def shifted(self, cycles: int) -> "Waits":
        return Waits(self.low + cycles, self.high + cycles)

    def __str__(self) -> str:
        return str(self.low) if self.low == self.high else f"{self.low} to {self.high}"


def over_table_bus(offset: int) -> bool:
    reg = BY_OFFSET.get(offset & ~0x3)
    return reg is not None and reg.table in TABLE_BUS


def read_refused(offset: int) -> bool:
    """Only an unmapped word refuses a read."""
    return (offset & ~0x3) not in BY_OFFSET


def wait_states(offset: int, write: bool, error: bool, leftover: bool = False) -> Waits:
    """Wait states of one access; leftover marks PSEL and PENABLE high in cycle 0."""
    if error:
        waits = Waits(0, 0)
    elif over_table_bus(offset):
        waits = Waits(TABLE_BUS_WAITS_MIN, TABLE_WAIT_MAX)
    elif write:
        waits = Waits(0, 0)
    else:
        waits = Waits(REGISTER_READ_WAITS, REGISTER_READ_WAITS)

    # cycle 0 is taken as the capture cycle, so the access ends one cycle late
    return waits.shifted(1) if leftover else waits


def completion(capture: int, offset: int, write: bool, error: bool) -> Waits:
    """Completion cycles of an access captured in the given cycle.

    The capture cycle is the setup cycle S, or cycle 0 for an access left over
    from reset.
    """
    return wait_states(offset, write, error).shifted(capture + 1)


def sample_cycle(capture: int) -> int:
    """Cycle whose value a register read returns, its first access cycle."""
    return capture + 1


def capture_for_sample(sample: int) -> int:
    """Setup cycle of a register read that returns the value of the given cycle."""
    return sample - 1
