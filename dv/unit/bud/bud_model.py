# =============================================================================
# bud_model.py : cycle model of the allocator, from its specification
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

BUDGET_MAX = 0xFFFF
LEVEL_BITS = 32
PASS_CYCLES = 100


@dataclass
class Entry:
    weight: int = 0
    cap: int = 0
    floor: int = 0


def water_fill(budget: int, entries: list[Entry], demand: list[int], hot: list[bool]) -> list[int]:
    """Grants of one pass for the raised budget Bp."""
    share = [(e.weight * budget) >> 16 for e in entries]
    capx = []
    for d, e in enumerate(entries):
        limit = min(e.cap, demand[d])
        if hot[d]:
            limit = min(limit, share[d])
        capx.append(limit)

    def grants(level: int) -> list[int]:
        return [max(e.floor, min((e.weight * level) >> 16, capx[d])) for d, e in enumerate(entries)]

    level = 0
    for k in range(LEVEL_BITS - 1, -1, -1):
        trial = level | (1 << k)
        if sum(grants(trial)) <= budget:
            level = trial
    return grants(level)


@dataclass
class Inputs:
    enable: bool = False
    boundary: bool = False
    tick: bool = False
    start: bool = False
    alert: bool = False
    budget: int = 0
    hot: list[bool] = field(default_factory=list)
    demand: list[int] = field(default_factory=list)
    table: list[Entry] = field(default_factory=list)
    commit: bool = False


@dataclass
class Outputs:
    done: bool = False
    refused: bool = False
    floor_sum: int = 0
    busy: bool = False
    valid: bool = False
    drop: bool = False
    budget: int = 0
    grants: list[int] = field(default_factory=list)


class BudModel:
    def __init__(self, domains: int) -> None:
        self.domains = domains
        self.reset()

    def reset(self) -> None:
        self.active = [Entry() for _ in range(self.domains)]
        self.out = Outputs(grants=[0] * self.domains)
        self.pass_budget = 0
        self.pass_grants: list[int] = []
        self.pass_floors = [0] * self.domains
        self.publish_in = 0  # cycles until publication, 0 when idle
        self.in_force = False

    def floor_sum(self) -> int:
        return sum(e.floor for e in self.active)

    def step(self, i: Inputs) -> Outputs:
        """Take the inputs of cycle t and return the outputs of cycle t+1."""
        o = self.out
        nxt = Outputs(floor_sum=o.floor_sum, budget=o.budget, grants=list(o.grants))

        # pass, an alert drops at once from the lower of its budget and the one in force
        if i.start and i.enable:
            if i.alert:
                bp = max(min(i.budget, o.budget) if self.in_force else i.budget, o.floor_sum)
                nxt.drop = True
                nxt.budget = bp
                nxt.grants = [e.floor for e in self.active]
            else:
                bp = max(i.budget, o.floor_sum)
            self.pass_budget = bp
            self.pass_floors = [e.floor for e in self.active]
            self.pass_grants = water_fill(bp, [Entry(e.weight, e.cap, e.floor) for e in self.active],
                                          list(i.demand), list(i.hot))
            self.publish_in = PASS_CYCLES - 1
        elif self.publish_in:
            self.publish_in -= 1
            if self.publish_in == 0:
                nxt.valid = True
                nxt.budget = self.pass_budget
                nxt.grants = list(self.pass_grants)
        nxt.busy = self.publish_in != 0

        # commit
        if i.boundary and i.tick and i.commit:
            total = sum(e.floor for e in i.table)
            bad = total > BUDGET_MAX or any(e.floor > e.cap for e in i.table)
            nxt.refused = bad
            nxt.done = not bad
            if not bad:
                self.active = [Entry(e.weight, e.cap, e.floor) for e in i.table]
                nxt.floor_sum = total

        self.in_force = self.in_force or nxt.valid or nxt.drop
        self.out = nxt
        return nxt
