# =============================================================================
# evt_model.py : cycle model of the telemetry ingest unit
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

NUM_CORES = 64
FIFO_DEPTH = 2
COUNT_MAX = (1 << 32) - 1

BEAT0, BEAT1, BEAT2, DISCARD = range(4)


@dataclass
class EvtInputs:
    tvalid: int = 0
    tdata: int = 0
    tlast: int = 0
    tid: int = 0
    tuser: int = 0
    boundary: int = 0
    number: int = 0
    record_ready: int = 0
    clear: int = 0


@dataclass
class EvtOutputs:
    tready: int = 0
    record_valid: int = 0
    record: int = 0
    collecting: int = 0
    counts: dict = field(default_factory=dict)
    stale: int = 0
    error_event: int = 0
    gap_event: int = 0
    stale_event: int = 0
    beat: int = 0
    accepted: int = 0


class EvtModel:
    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.state = BEAT0
        self.core = 0
        self.number = 0
        self.beats = [0, 0]
        self.collecting = 0
        self.collect_valid = False
        self.received = [False] * NUM_CORES
        self.last = [0] * NUM_CORES
        self.last_valid = [False] * NUM_CORES
        self.stale = [False] * NUM_CORES
        self.counts = {name: 0 for name in ("accepted", "duplicate", "late", "gap", "malformed")}
        self.events = (0, 0, 0)
        self.fifo: list[int] = []

    def step(self, i: EvtInputs) -> EvtOutputs:
        out = EvtOutputs(
            tready=int(len(self.fifo) < FIFO_DEPTH),
            record_valid=int(bool(self.fifo)),
            record=self.fifo[0] if self.fifo else 0,
            collecting=self.collecting,
            counts=dict(self.counts),
            stale=sum(1 << k for k in range(NUM_CORES) if self.stale[k]),
            error_event=self.events[0],
            gap_event=self.events[1],
            stale_event=self.events[2],
        )
        beat = i.tvalid and out.tready
        out.beat = int(beat)

        # framing
        malformed = complete = False
        if beat:
            mismatch = i.tid != self.core or i.tuser != self.number
            if self.state == BEAT0:
                if i.tlast:
                    malformed = True
                else:
                    self.core, self.number, self.beats[0] = i.tid, i.tuser, i.tdata
                    self.state = BEAT1
            elif self.state == BEAT1:
                if i.tlast or mismatch:
                    malformed = True
                    self.state = BEAT0 if i.tlast else DISCARD
                else:
                    self.beats[1] = i.tdata
                    self.state = BEAT2
            elif self.state == BEAT2:
                if not i.tlast or mismatch:
                    malformed = True
                    self.state = BEAT0 if i.tlast else DISCARD
                else:
                    complete = True
                    self.state = BEAT0
            elif i.tlast:
                self.state = BEAT0

        # classification with the values held in this cycle
        accept = duplicate = late = gap = False
        if complete:
            core = self.core
            distance = (self.number - self.collecting) & 0xFF
            if not self.collect_valid or distance != 0:
                late = True
            elif self.received[core]:
                duplicate = True
            else:
                accept = True
                gap = self.last_valid[core] and self.number != ((self.last[core] + 1) & 0xFF)
        out.accepted = int(accept)

        # FIFO, pop of the head and push of the new record
        if out.record_valid and i.record_ready:
            self.fifo.pop(0)
        if accept:
            record = (self.core << 200) | (self.number << 192) | (i.tdata << 128) | (self.beats[1] << 64) | self.beats[0]
            self.fifo.append(record)
            self.received[self.core] = True
            self.last[self.core] = self.number
            self.last_valid[self.core] = True

        # boundary
        stale_event = 0
        if i.boundary:
            if self.collect_valid:
                before = self.stale
                self.stale = [not r for r in self.received]
                stale_event = int(any(now and not was for now, was in zip(self.stale, before)))
            self.received = [False] * NUM_CORES
            self.collecting = i.number
            self.collect_valid = True

        # counters, the clear first
        for name, event in (
            ("accepted", accept),
            ("duplicate", duplicate),
            ("late", late),
            ("gap", gap),
            ("malformed", malformed),
        ):
            base = 0 if i.clear else self.counts[name]
            self.counts[name] = base + 1 if event and base != COUNT_MAX else base
        self.events = (int(duplicate or late or malformed), int(gap), stale_event)
        return out
