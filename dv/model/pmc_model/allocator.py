# =============================================================================
# allocator.py : allocator water-fill and budget commit model
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

NUM_DOMAINS = 9
FLOOR_SUM_LIMIT = 0xFFFF
LEVEL_BITS = 32


@dataclass
class BudgetEntry:
    weight: int = 0
    cap: int = 0
    floor: int = 0


def commit_outcome(table: list[BudgetEntry]) -> str:
    """done or refused, as the check in the commit cycle decides."""
    if any(entry.floor > entry.cap for entry in table):
        return "refused"
    if sum(entry.floor for entry in table) > FLOOR_SUM_LIMIT:
        return "refused"
    return "done"


def water_fill(budget: int, table: list[BudgetEntry], demand: list[int], hot: list[bool]) -> list[int]:
    """Grants of a pass at the largest level whose grants fit the budget."""
    shares = [(entry.weight * budget) >> 16 for entry in table]
    caps = [
        min(entry.cap, demand[d], shares[d] if hot[d] else 0xFFFF)
        for d, entry in enumerate(table)
    ]

    def grants_at(level: int) -> list[int]:
        return [
            max(entry.floor, min((entry.weight * level) >> 16, caps[d]))
            for d, entry in enumerate(table)
        ]

    level = 0
    for bit in range(LEVEL_BITS - 1, -1, -1):
        trial = level | (1 << bit)
        if sum(grants_at(trial)) <= budget:
            level = trial
    return grants_at(level)


@dataclass
class AllocatorModel:
    """Active table, floor sum and the published budget and grants of pmc_bud."""

    table: list[BudgetEntry] = field(default_factory=lambda: [BudgetEntry() for _ in range(NUM_DOMAINS)])
    budget: int = 0
    grants: list[int] = field(default_factory=lambda: [0] * NUM_DOMAINS)

    def reset(self) -> None:
        self.table = [BudgetEntry() for _ in range(NUM_DOMAINS)]
        self.budget = 0
        self.grants = [0] * NUM_DOMAINS

    @property
    def floor_sum(self) -> int:
        return sum(entry.floor for entry in self.table)

    def commit(self, shadow: list[BudgetEntry]) -> str:
        outcome = commit_outcome(shadow)
        if outcome == "done":
            self.table = [BudgetEntry(e.weight, e.cap, e.floor) for e in shadow]
        return outcome
