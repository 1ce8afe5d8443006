# =============================================================================
# pwe_port_tests.py : coefficient RAM port bounds of the estimator
# =============================================================================

from __future__ import annotations

from collections import Counter, defaultdict

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from pwe_model import NUM_CLUSTERS, NUM_CORES, NUM_EVENTS
from pwe_tests import Bench, field, seed_of

# worst answers in cycles after the request or the commit boundary; a read never
# waits behind the copy, so records alone set its worst case
TABLE_READ_WORST = 5
TABLE_WRITE_WORST = 10
COMMIT_ANSWER_WORST = 1674
COPY_ANSWER_WORST = 211
RECORD_SPACING = 3
# a commit may be written again from the access after its done answer
RECOMMIT_DELAY = 3


class PortBench(Bench):
    """The unit bench with table request gaps and commits driven for the port bounds."""

    def __init__(self, dut, seed: int) -> None:
        super().__init__(dut, seed)
        self.gaps = (1, 2, 3, 4)
        self.recommit: set[int] = set()
        self.recommit_at: dict[int, int] = {}

    async def step(self) -> None:
        active = self.table_active
        pending = list(self.coef_commit)
        await super().step()
        if active is not None and self.table_active is None:
            self.table_gap = self.rng.choice(self.gaps)
        for c in range(NUM_CLUSTERS):
            if pending[c] and not self.coef_commit[c] and c in self.recommit:
                self.recommit_at[c] = self.cycle + RECOMMIT_DELAY
            if self.recommit_at.get(c) == self.cycle:
                del self.recommit_at[c]
                self.coef_commit[c] = 1


class PortMonitor:
    """Table answers and commit answers as seen on the ports."""

    def __init__(self, bench: PortBench) -> None:
        self.bench = bench
        self.cycle = 0
        self.last_pop: int | None = None
        self.request: tuple[int, bool, int | None, bool] | None = None
        self.answers: dict[str, list[int]] = {"read": [], "write": []}
        self.by_phase: dict[tuple[str, int | None, bool], Counter] = defaultdict(Counter)
        self.applied: dict[int, int] = {}
        self.overlapped: dict[int, list[bool]] = defaultdict(list)
        self.commit_answers: list[tuple[int, int, int]] = []
        self.late: list[str] = []
        cocotb.start_soon(self.run())

    async def run(self) -> None:
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                self.request = None
                self.applied.clear()
                continue
            self.sample(dut)
            self.cycle += 1

    def sample(self, dut) -> None:
        if int(dut.record_valid_i.value) and int(dut.record_ready_o.value):
            self.last_pop = self.cycle
        table = int(dut.table_i.value)
        valid, write = field(table, 45, 1), field(table, 44, 1)
        ready = field(int(dut.table_o.value), 32, 1)
        if valid and self.request is None:
            # phase: cycles since the last record taken, with any copy running
            phase = None if self.last_pop is None else min(self.cycle - self.last_pop, RECORD_SPACING)
            self.request = (self.cycle, bool(write), phase, any(self.bench.model.copy_running))
        if self.request is not None and ready:
            start, write, phase, copying = self.request
            kind = "write" if write else "read"
            wait = self.cycle - start
            self.answers[kind].append(wait)
            self.by_phase[(kind, phase, copying)][wait] += 1
            self.request = None

        # commits: applied at a boundary with the level high and no copy outstanding
        level = int(dut.coef_commit_i.value)
        done = int(dut.coef_commit_o.value)
        boundary = field(int(dut.timebase_o.value), 10, 1)
        for c in range(NUM_CLUSTERS):
            answered = field(done, 3 * c + 2, 1)
            if answered and c in self.applied:
                applied = self.applied.pop(c)
                self.commit_answers.append((c, applied, self.cycle - applied))
            elif boundary and field(level, c, 1) and c not in self.applied and not answered:
                self.applied[c] = self.cycle
                self.overlapped[c].append(len(self.applied) > 1)
        for c, applied in list(self.applied.items()):
            if self.cycle - applied > COMMIT_ANSWER_WORST:
                self.late.append(f"cluster {c} applied in {applied} unanswered in {self.cycle}")
                del self.applied[c]


@cocotb.test()
async def table_answer_at_every_phase(dut):
    """Table reads and writes at every phase of records at the maximum rate while copies run."""
    bench = PortBench(dut, seed_of("table_answer_at_every_phase"))
    await bench.start()
    monitor = PortMonitor(bench)
    bench.cfg.interval_len = 256
    bench.record_rate = 1.0
    bench.send_fraction = 1.0
    bench.record_spacing = RECORD_SPACING
    await bench.load_all_coefficients()

    # clusters 4 to 7 copy over and over, so writes go to clusters 0 to 3
    bench.recommit = {4, 5, 6, 7}
    for c in bench.recommit:
        bench.coef_commit[c] = 1
    for _ in range(6000):
        if bench.rng.random() < 0.5:
            bench.table_ops.append(("read", bench.rng.randrange(1024), 0))
        else:
            bench.table_ops.append(("write", bench.rng.randrange(512), bench.rng.getrandbits(16)))
    await bench.run_until(lambda: not bench.table_ops and bench.table_active is None, 200000)
    bench.recommit.clear()
    await bench.run(2000)

    for kind in ("read", "write"):
        cells = {key[1:]: dict(sorted(count.items())) for key, count in monitor.by_phase.items() if key[0] == kind}
        dut._log.info("%s answers by (cycles since a record, copy running): %s", kind, dict(sorted(
            cells.items(), key=str)))
    worst = {kind: max(waits) for kind, waits in monitor.answers.items()}
    dut._log.info("longest answers %s over %s requests", worst,
                  {kind: len(waits) for kind, waits in monitor.answers.items()})
    assert worst["read"] <= TABLE_READ_WORST and worst["write"] <= TABLE_WRITE_WORST, worst
    for kind in ("read", "write"):
        for phase in range(RECORD_SPACING + 1):
            assert monitor.by_phase[(kind, phase, True)], f"no {kind} {phase} cycles after a record with a copy"
    assert worst == {"read": TABLE_READ_WORST, "write": TABLE_WRITE_WORST}, f"stated worst case not reached: {worst}"
    assert not monitor.late, monitor.late[:5]


@cocotb.test()
async def commit_answer_under_recommits(dut):
    """Cluster 7 committed while clusters 0 to 6 commit again after every answer."""
    bench = PortBench(dut, seed_of("commit_answer_under_recommits"))
    await bench.start()
    monitor = PortMonitor(bench)
    bench.cfg.interval_len = 256
    bench.record_rate = 1.0
    bench.send_fraction = 1.0
    bench.record_spacing = RECORD_SPACING
    await bench.load_all_coefficients()

    bench.recommit = set(range(NUM_CLUSTERS - 1))
    for c in bench.recommit:
        bench.coef_commit[c] = 1
    for _ in range(2000):
        bench.table_ops.append(("read", bench.rng.randrange(1024), 0))
    await bench.run(3 * 256)
    for _ in range(3):
        bench.coef_commit[NUM_CLUSTERS - 1] = 1
        await bench.run_until(lambda: not bench.coef_commit[NUM_CLUSTERS - 1], 2 * COMMIT_ANSWER_WORST)
        await bench.run(bench.rng.randint(100, 700))
    bench.recommit.clear()
    bench.table_ops.clear()
    await bench.run_until(lambda: not any(bench.coef_commit) and bench.table_active is None, 4 * COMMIT_ANSWER_WORST)

    answers = monitor.commit_answers
    last = [wait for c, _, wait in answers if c == NUM_CLUSTERS - 1]
    dut._log.info("%d commits answered, longest %d cycles after the boundary, cluster 7 in %s",
                  len(answers), max(wait for _, _, wait in answers), last)
    assert not monitor.late, monitor.late[:5]
    assert len(last) == 3, f"cluster 7 answered {len(last)} of 3 commits"
    assert all(monitor.overlapped[NUM_CLUSTERS - 1]), "a commit of cluster 7 overlapped no other copy"
    assert all(wait <= COMMIT_ANSWER_WORST for _, _, wait in answers)


@cocotb.test()
async def copy_answer_bound_reached(dut):
    """A copy whose every port access waits five cycles answers at the stated bound."""
    bench = PortBench(dut, seed_of("copy_answer_bound_reached"))
    await bench.start()
    monitor = PortMonitor(bench)
    bench.cfg.interval_len = 256
    await bench.load_all_coefficients()
    await bench.commit(list(range(NUM_CLUSTERS)))
    bench.record_rate = 0.0
    bench.gaps = (1,)
    await bench.run(300)
    earlier = len(monitor.commit_answers)

    # cluster 7 alone, applied at the next boundary b, with the port idle around it
    await bench.run_until(lambda: bench.boundary_at == bench.cycle - 1, 1000)
    bench.coef_commit[NUM_CLUSTERS - 1] = 1
    first = bench.boundary_at
    await bench.run_until(lambda: bench.boundary_at != first, 1000)
    boundary = bench.boundary_at
    await bench.run(2)

    # From b+3, the first cycle of the copy, each 13-cycle row of the copy meets
    # records in cycles 0, 3, 7 and 10 and reads issued in cycles 1 and 8.
    # The reads take the free cycles the copy wants, so each copy access waits
    # behind two records, one read and two more records.
    cores = iter(range(NUM_CORES))
    for offset in range(260):
        row, phase = divmod(offset, 13)
        if row < 16 and phase in (0, 3, 7, 10):
            deltas = [bench.rng.getrandbits(12) for _ in range(NUM_EVENTS)]
            bench.record_queue.append((next(cores), bench.collecting, deltas))
        if row < 16 and phase in (1, 8):
            bench.table_ops.append(("read", bench.rng.randrange(1024), 0))
        await bench.step()
    assert not bench.errors, "\n".join(bench.errors)

    answers = [(applied, wait) for c, applied, wait in monitor.commit_answers[earlier:]]
    dut._log.info("copy of cluster 7 applied at the boundary in cycle %d answered %s cycles later",
                  boundary, [wait for _, wait in answers])
    assert len(answers) == 1, answers
    assert answers[0][1] == COPY_ANSWER_WORST, f"answer in b+{answers[0][1]}, stated worst b+{COPY_ANSWER_WORST}"
