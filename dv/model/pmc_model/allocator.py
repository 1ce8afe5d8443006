# =============================================================================
# allocator.py : allocator water-fill, passes and budget commit model
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

NUM_DOMAINS = 9
FLOOR_SUM_LIMIT = 0xFFFF
LEVEL_BITS = 32
PASS_CYCLES = 100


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


def pass_budget(request: int, alert: bool, in_force: int | None, floor_sum: int) -> int:
    """Budget Bp latched at a start, from the request and the pair in force.

    An alert pass starts from the lower of the limiter's alert budget and the
    budget in force, or from its own budget while none is in force (None,
    after reset until the first publication). Every pass covers the active
    floors.
    """
    if alert and in_force is not None:
        return max(min(request, in_force), floor_sum)
    return max(request, floor_sum)


# =============================================================================
# Pass timeline
# =============================================================================


@dataclass
class PassStart:
    """A cycle with budget_i.start and enable_i high, with what the pass latches."""

    cycle: int
    budget: int
    alert: bool
    table: list[BudgetEntry]
    demand: list[int]
    hot: list[bool] | None = None


@dataclass
class Publication:
    """The published pair from a cycle on, and the pulse that brought it."""

    cycle: int
    budget: int
    grants: list[int]
    drop: bool = False
    start: int | None = None


def publications(starts: list[PassStart], initial: Publication, in_force: bool = False) -> list[Publication]:
    """Every change of budget_o and grant_o after the given starts.

    A start in cycles s+1 to s+99 of a running pass aborts it. A start in
    cycle s+100 or later sees that pass published. An alert pass drops every
    grant to its floor in cycle s+1, a tick pass leaves the pair in force
    until it publishes in cycle s+100. The initial pair is the reset pair
    unless in_force says it was published.
    """
    timeline = [initial]
    budget_in_force = initial.budget if in_force else None
    running: tuple[int, int, list[int]] | None = None

    for start in sorted(starts, key=lambda s: s.cycle):
        if running is not None:
            begin, budget, grants = running
            if begin + PASS_CYCLES <= start.cycle:
                timeline.append(Publication(begin + PASS_CYCLES, budget, grants, False, begin))
                budget_in_force = budget
            running = None

        floors = [entry.floor for entry in start.table]
        budget = pass_budget(start.budget, start.alert, budget_in_force, sum(floors))
        if start.alert:
            timeline.append(Publication(start.cycle + 1, budget, floors, True, start.cycle))
            budget_in_force = budget
        hot = start.hot or [False] * len(start.table)
        running = (start.cycle, budget, water_fill(budget, start.table, start.demand, hot))

    if running is not None:
        begin, budget, grants = running
        timeline.append(Publication(begin + PASS_CYCLES, budget, grants, False, begin))
    return timeline


def pair_at(timeline: list[Publication], cycle: int) -> Publication:
    """The publication in force in a cycle."""
    current = timeline[0]
    for publication in timeline:
        if publication.cycle <= cycle:
            current = publication
    return current


# =============================================================================
# Active table
# =============================================================================


@dataclass
class AllocatorModel:
    """Active table, floor sum and the published budget and grants of pmc_bud."""

    table: list[BudgetEntry] = field(default_factory=lambda: [BudgetEntry() for _ in range(NUM_DOMAINS)])
    budget: int = 0
    grants: list[int] = field(default_factory=lambda: [0] * NUM_DOMAINS)
    in_force: bool = False

    def reset(self) -> None:
        self.table = [BudgetEntry() for _ in range(NUM_DOMAINS)]
        self.budget = 0
        self.grants = [0] * NUM_DOMAINS
        self.in_force = False

    @property
    def floor_sum(self) -> int:
        return sum(entry.floor for entry in self.table)

    def commit(self, shadow: list[BudgetEntry]) -> str:
        outcome = commit_outcome(shadow)
        if outcome == "done":
            self.table = [BudgetEntry(e.weight, e.cap, e.floor) for e in shadow]
        return outcome

    def publish(self, request: int, alert: bool, demand: list[int], hot: list[bool] | None = None) -> Publication:
        """A pass that runs to completion from the pair in force, without a crossing start."""
        budget = pass_budget(request, alert, self.budget if self.in_force else None, self.floor_sum)
        self.budget = budget
        self.in_force = True
        self.grants = water_fill(budget, self.table, demand, hot or [False] * len(self.table))
        return Publication(0, self.budget, list(self.grants))
