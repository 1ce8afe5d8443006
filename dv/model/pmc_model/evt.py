# =============================================================================
# evt.py : cycle model of telemetry ingest
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

NUM_CORES = 64
NUM_EVENTS = 16
DELTA_BITS = 12
BEAT_BITS = 64
NUMBER_MODULO = 256
COUNTER_MAX = 0xFFFF_FFFF

BEAT0, BEAT1, BEAT2, DISCARD = "BEAT0", "BEAT1", "BEAT2", "DISCARD"
COUNTERS = ("accepted", "duplicate", "late", "gap", "malformed")


@dataclass
class Beat:
    data: int
    last: bool
    core: int
    number: int


@dataclass
class Record:
    core: int
    number: int
    deltas: list[int]


@dataclass
class IngestResult:
    """What one cycle of the ingest produced."""

    record: Record | None = None
    dropped: Record | None = None
    outcome: str | None = None
    gap: bool = False
    malformed: bool = False


def unpack_deltas(value: int) -> list[int]:
    mask = (1 << DELTA_BITS) - 1
    return [(value >> (DELTA_BITS * event)) & mask for event in range(NUM_EVENTS)]


@dataclass
class TelemetryState:
    framer: str = BEAT0
    first_core: int = 0
    first_number: int = 0
    data: list[int] = field(default_factory=list)
    collecting: int = 0
    collect_valid: bool = False
    received: list[bool] = field(default_factory=lambda: [False] * NUM_CORES)
    last_number: list[int] = field(default_factory=lambda: [0] * NUM_CORES)
    last_valid: list[bool] = field(default_factory=lambda: [False] * NUM_CORES)
    stale: list[bool] = field(default_factory=lambda: [False] * NUM_CORES)
    counters: dict[str, int] = field(default_factory=lambda: dict.fromkeys(COUNTERS, 0))


class TelemetryModel:
    """pmc_evt: framer, interval check, gap and stale tracking, counters.

    step() takes the inputs of one cycle and moves the state to the next
    cycle; every attribute read between two steps is the value held in the
    cycle that the next step will process.
    """

    unit = "pmc_evt"
    modelled = True

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.state = TelemetryState()
        # event outputs, high in the cycle after their cause
        self.error_event = False
        self.gap_event = False
        self.stale_event = False

    # ---- one cycle ----------------------------------------------------------

    def step(self, beat: Beat | None, boundary: bool, number: int, clear: bool) -> IngestResult:
        state = self.state
        result = IngestResult()
        if beat is not None:
            self._frame(beat, result)

        # classification uses C, V, G, L and LV of this cycle
        events = dict.fromkeys(COUNTERS, 0)
        if result.record is not None:
            record = result.record
            core = record.core
            distance = (record.number - state.collecting) % NUMBER_MODULO
            if not state.collect_valid or distance != 0:
                result.outcome = "late"
            elif state.received[core]:
                result.outcome = "duplicate"
            else:
                result.outcome = "accepted"
                if state.last_valid[core] and record.number != (state.last_number[core] + 1) % NUMBER_MODULO:
                    result.gap = True
            events[result.outcome] += 1
            if result.gap:
                events["gap"] += 1
        if result.malformed:
            events["malformed"] += 1

        # next-cycle event pulses
        self.error_event = result.malformed or result.outcome in ("late", "duplicate")
        self.gap_event = result.gap
        self.stale_event = False

        accepted_core = result.record.core if result.outcome == "accepted" else None
        if result.outcome != "accepted":
            result.dropped = result.record
            result.record = None

        # collection close and stale flags at a boundary with V set
        # TLM_STALE only for a core whose flag was clear before the boundary
        if boundary and state.collect_valid:
            before = list(state.stale)
            for core in range(NUM_CORES):
                got = state.received[core] or core == accepted_core
                state.stale[core] = not got
            self.stale_event = any(now and not was for now, was in zip(state.stale, before))
            state.received = [False] * NUM_CORES
        elif accepted_core is not None:
            state.received[accepted_core] = True
        if accepted_core is not None:
            state.last_number[accepted_core] = result.record.number
            state.last_valid[accepted_core] = True
        if boundary:
            state.collecting = number
            state.collect_valid = True

        # counters, clear first
        for name in COUNTERS:
            value = 0 if clear else state.counters[name]
            state.counters[name] = min(value + events[name], COUNTER_MAX)
        return result

    def _frame(self, beat: Beat, result: IngestResult) -> None:
        state = self.state
        if state.framer == BEAT0:
            if beat.last:
                result.malformed = True
                return
            state.first_core, state.first_number = beat.core, beat.number
            state.data = [beat.data]
            state.framer = BEAT1
        elif state.framer == BEAT1:
            if beat.last or beat.core != state.first_core or beat.number != state.first_number:
                result.malformed = True
                state.framer = BEAT0 if beat.last else DISCARD
                return
            state.data.append(beat.data)
            state.framer = BEAT2
        elif state.framer == BEAT2:
            if not beat.last or beat.core != state.first_core or beat.number != state.first_number:
                result.malformed = True
                state.framer = BEAT0 if beat.last else DISCARD
                return
            state.data.append(beat.data)
            value = sum(word << (BEAT_BITS * index) for index, word in enumerate(state.data))
            result.record = Record(state.first_core, state.first_number, unpack_deltas(value))
            state.framer = BEAT0
        else:
            if beat.last:
                state.framer = BEAT0

    # ---- register views -----------------------------------------------------

    def counter(self, name: str) -> int:
        return self.state.counters[name]

    def stale_words(self) -> tuple[int, int]:
        value = sum(1 << core for core, flag in enumerate(self.state.stale) if flag)
        return value & 0xFFFF_FFFF, value >> 32

    @property
    def collecting(self) -> int:
        return self.state.collecting
