# =============================================================================
# sbx.py : socket budget exchange of pmc_sbx, cycle by cycle
# =============================================================================

from __future__ import annotations

import random
from collections import OrderedDict, deque
from dataclasses import dataclass, field

SOCKETS      = 4
F_MIN        = 5 << 7
K_MAX        = 0xFFFF
POWER_MAX    = 0xFFFF
BOARD_MAX    = (1 << 18) - 1
BOARD_RESET  = 500 << 7
CAP_RESET    = 500 << 7
D_LINK       = 1024
APPLY_TIME   = 8
T_BITS       = 24
T_MASK       = (1 << T_BITS) - 1
T_HALF       = 1 << (T_BITS - 1)
HOLD         = (1 << 23) + 2 * D_LINK
COUNT_MAX    = 0xFFFF_FFFF
NUMBER_MASK  = 0xF
LEVEL_BITS   = 18

PERIOD_MIN, PERIOD_MAX, PERIOD_RESET = 10, 20, 16
RETRY_MIN, RETRY_MAX, RETRY_RESET    = 2 * D_LINK + 128, 0xFFFF, 4096
LEASE_MAX, LEASE_RESET               = 23, 18

# ---- Message types -------------------------------------------------------------

JOIN   = 1
LEAVE  = 2
REPORT = 3
ACK    = 4
RESYNC = 5
GRANT  = 6
ECHO   = 7
TYPE_NAMES = ("unknown", "join", "leave", "report", "ack", "resync", "grant", "echo")
MEMBER_TYPES = (JOIN, LEAVE, REPORT, ACK)
COORDINATOR_TYPES = (RESYNC, GRANT, ECHO)

# ---- Coordinator member states ---------------------------------------------------

ABSENT  = 0
SYNCING = 1
ACTIVE  = 2
EXPIRED = 3
STATE_NAMES = ("absent", "syncing", "active", "expired")

# ---- Drop reasons ----------------------------------------------------------------

DROP_CRC       = "crc"
DROP_DST       = "dst"
DROP_TYPE      = "type"
DROP_SRC       = "src"
DROP_DIRECTION = "direction"


# =============================================================================
# Messages
# =============================================================================


@dataclass(slots=True)
class Message:
    """One beat's fields; number is REPORT_NO or ECHO_NO by direction."""

    kind: int
    src: int
    dst: int
    number: int = 0
    epoch: int = 0
    seq: int = 0
    average: int = 0
    demand: int = 0
    grant: int = 0
    floor: int = 0
    lease: int = 0
    lost: int = 0


def crc8(data: int) -> int:
    """CRC-8, polynomial 0x07, initial value 0, bits 55 down to 0."""
    crc = 0
    for bit in range(55, -1, -1):
        feedback = ((crc >> 7) ^ (data >> bit)) & 1
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def pack(message: Message) -> int:
    body = (message.kind & 7) << 53 | (message.src & 3) << 51 | (message.dst & 3) << 49
    body |= (message.number & NUMBER_MASK) << 45
    if message.kind in COORDINATOR_TYPES:
        body |= (message.epoch & NUMBER_MASK) << 41 | (message.seq & NUMBER_MASK) << 37
        body |= (message.grant & 0xFFFF) << 21 | (message.floor & 0xFFFF) << 5 | (message.lease & 0x1F)
    else:
        body |= (message.average & 0xFFFF) << 29 | (message.demand & 0xFFFF) << 13
        body |= (message.epoch & NUMBER_MASK) << 9 | (message.seq & NUMBER_MASK) << 5
        body |= (message.lost & 1) << 4
    return crc8(body) << 56 | body


def unpack(beat: int) -> Message:
    kind = (beat >> 53) & 7
    message = Message(kind=kind, src=(beat >> 51) & 3, dst=(beat >> 49) & 3, number=(beat >> 45) & NUMBER_MASK)
    if kind in COORDINATOR_TYPES:
        message.epoch = (beat >> 41) & NUMBER_MASK
        message.seq = (beat >> 37) & NUMBER_MASK
        message.grant = (beat >> 21) & 0xFFFF
        message.floor = (beat >> 5) & 0xFFFF
        message.lease = beat & 0x1F
    else:
        message.average = (beat >> 29) & 0xFFFF
        message.demand = (beat >> 13) & 0xFFFF
        message.epoch = (beat >> 9) & NUMBER_MASK
        message.seq = (beat >> 5) & NUMBER_MASK
        message.lost = (beat >> 4) & 1
    return message


def drop_reason(beat: int, socket: int, count: int) -> str | None:
    """The receive checks; None for a beat that passes."""
    if (beat >> 56) & 0xFF != crc8(beat & ((1 << 56) - 1)):
        return DROP_CRC
    kind = (beat >> 53) & 7
    src = (beat >> 51) & 3
    dst = (beat >> 49) & 3
    if dst != socket:
        return DROP_DST
    if kind == 0:
        return DROP_TYPE
    if src >= count:
        return DROP_SRC
    if kind in MEMBER_TYPES and socket != 0:
        return DROP_DIRECTION
    if kind in COORDINATOR_TYPES and (src != 0 or socket == 0):
        return DROP_DIRECTION
    return None


def strap_count(count: int) -> int:
    return count if 1 <= count <= SOCKETS else 1


# =============================================================================
# Water-fill
# =============================================================================


def filled(level: int, demands: list[int], floors: list[int], caps: list[int]) -> list[int]:
    return [min(cap, max(floor, min(demand, level))) for demand, floor, cap in zip(demands, floors, caps)]


def water_fill(power: int, demands: list[int], floors: list[int], caps: list[int]) -> tuple[int, list[int]]:
    """Highest 18-bit level L with S(L) <= P, by bisection from bit 17, and the targets."""
    level = 0
    for bit in range(LEVEL_BITS - 1, -1, -1):
        trial = level | (1 << bit)
        if sum(filled(trial, demands, floors, caps)) <= power:
            level = trial
    return level, filled(level, demands, floors, caps)


def fill_cycles(members: int) -> int:
    return LEVEL_BITS * members + 2


# =============================================================================
# Ports
# =============================================================================


@dataclass(slots=True)
class SbxInputs:
    rx_valid: bool = False
    rx_data: int = 0
    tx_ready: bool = True
    average: int = 0
    demand: int = 0


@dataclass(slots=True)
class SbxOutputs:
    tx_valid: bool
    tx_data: int
    rx_ready: bool
    ceiling: int
    active: bool
    events: list = field(default_factory=list)


# =============================================================================
# Coordinator table entry
# =============================================================================


@dataclass(slots=True)
class Entry:
    """Per-member state at the coordinator; timers hold the cycle at which they run out."""

    state: int = ABSENT
    epoch: int = 0
    seq: int = 0
    a: int = 0
    af: int = 0
    a_valid: bool = False
    o_valid: bool = False
    o_grant: int = 0
    o_seq: int = 0
    o_floor: int = 0
    demand: int = 0
    average: int = 0
    report_no: int = 0
    t_r: int = 0
    lm: int = 0
    resend: bool = False
    fb: int = 0
    k: int = K_MAX
    resync_pending: bool = False
    resync_retry: int = 0
    grant_retry: int = 0


def counted(entry: Entry) -> int:
    if entry.state == ACTIVE:
        return max(entry.a, entry.o_grant if entry.o_valid else 0, entry.average)
    if entry.state == EXPIRED and entry.a_valid:
        return entry.fb
    return K_MAX


def floor_bound(entry: Entry) -> int:
    return max(entry.af, entry.o_floor if entry.o_valid else 0)


# =============================================================================
# One socket
# =============================================================================


class SbxSocket:
    """pmc_sbx of one socket, its member and, on socket 0, the coordinator."""


    def __init__(self, socket: int, count: int, hold: int = HOLD) -> None:
        self.socket = socket
        self.count_strap = count
        self.hold = hold
        self.reset()

    @property
    def count(self) -> int:
        return strap_count(self.count_strap)

    @property
    def coordinator(self) -> bool:
        return self.socket == 0 and self.count > 1

    # ---- Reset ---------------------------------------------------------------

    def reset(self) -> None:
        self.enable = False
        self.period = PERIOD_RESET
        self.retry = RETRY_RESET
        self.lease = LEASE_RESET
        self.board = BOARD_RESET
        self.floors = [F_MIN] * SOCKETS
        self.caps = [CAP_RESET] * SOCKETS
        self.locked = False
        self.p_in = BOARD_RESET
        self.grants = self.retries = self.dropped = self.lease_losses = 0

        self.cycle = 0
        self.t = 0
        self.tx_beat: int | None = None
        self.queue: OrderedDict[tuple[int, int], int] = OrderedDict()
        self.pending_events: list = []
        self.enabled_q = False

        # member
        self.c_in = F_MIN
        self.f_app = F_MIN
        self.epoch = 0
        self.resynced = False
        self.next_seq = 0
        self.last_applied: int | None = None
        self.report_next = 0
        self.sent_time = [0] * 16
        self.sent_valid = [False] * 16
        self.lease_live = False
        self.lease_end = 0
        self.lease_len: int | None = None
        self.lost = False
        self.joined = False
        self.pending: OrderedDict[int, int] = OrderedDict()
        self.last_release: int | None = None
        self.member_stage: int | None = None
        self.to_member: deque[int] = deque()

        # coordinator
        self.table = [Entry(k=K_MAX if member < self.count else 0) for member in range(SOCKETS)]
        self.sk = K_MAX * self.count
        self.coord_stage: int | None = None
        self.update_busy = False
        self.to_coordinator: deque[int] = deque()
        self.fill_done: int | None = None
        self.fill_snapshot: tuple | None = None
        self.targets = [0] * SOCKETS
        self.level = 0
        self.visits: deque[int] = deque()
        self.visit_beat: tuple | None = None

    def clear_counts(self) -> None:
        self.grants = self.retries = self.dropped = self.lease_losses = 0

    # ---- Registers -----------------------------------------------------------

    def floor_sum(self, floors: list[int] | None = None) -> int:
        floors = self.floors if floors is None else floors
        return sum(floors[:self.count])

    def lock(self) -> None:
        """CTRL.LOCK of pmc_top, cleared by reset only."""
        self.locked = True

    def write(self, name: str, value: int, index: int = 0) -> bool:
        """A register write; returns False for a refused write, which changes nothing."""
        # the count clear is a pulse, not a setting, so the lock leaves it alone
        accepted = (not self.locked or name == "SBX_CLEAR") and self._write(name, value, index)
        if not accepted and name == "SBX_BOARD":
            self.pending_events.append(("board_refused",))
        return accepted

    def _write(self, name: str, value: int, index: int) -> bool:
        if name == "SBX_CTRL":
            self.enable = bool(value & 1)
        elif name == "SBX_PERIOD":
            if not PERIOD_MIN <= value <= PERIOD_MAX or self.lease < value + 2:
                return False
            self.period = value
        elif name == "SBX_RETRY":
            if not RETRY_MIN <= value <= RETRY_MAX:
                return False
            self.retry = value
        elif name == "SBX_LEASE":
            if not self.period + 2 <= value <= LEASE_MAX:
                return False
            self.lease = value
        elif name == "SBX_BOARD":
            if not 0 <= value <= BOARD_MAX or value < self.floor_sum():
                return False
            self.board = value
        elif name == "SBX_FLOOR":
            floors = list(self.floors)
            floors[index] = value
            if value < F_MIN or value > self.caps[index] or self.floor_sum(floors) > self.board:
                return False
            self.floors = floors
        elif name == "SBX_CAP":
            if not self.floors[index] <= value <= POWER_MAX:
                return False
            self.caps[index] = value
        elif name == "SBX_CLEAR":
            if value & 1:
                self.clear_counts()
        else:
            raise KeyError(name)
        return True

    # ---- Output queue --------------------------------------------------------

    def enqueue(self, dst: int, kind: int, beat: int) -> None:
        # a newer message of the same member and kind replaces the older one
        key = (dst, kind)
        self.queue.pop(key, None)
        self.queue[key] = beat

    # ---- Member --------------------------------------------------------------

    def member_send(self, kind: int, seq: int | None = None) -> None:
        """Queue a member message; a newer one of the same kind takes the place of the older."""
        if kind == ACK:
            self.pending[kind] = (self.epoch, seq)
        else:
            self.pending[kind] = None

    def spacing(self) -> int:
        lease = self.period if self.lease_len is None else self.lease_len
        return 1 << (lease - 4)

    def member_release(self, inputs: SbxInputs) -> None:
        """Send a queued message once the spacing since the previous one has passed, LEAVE first,
        then ACK, JOIN and REPORT."""
        if not self.pending:
            return
        if self.last_release is not None and self.cycle - self.last_release < self.spacing():
            return
        kind = next(k for k in (LEAVE, ACK, JOIN, REPORT) if k in self.pending)
        held = self.pending.pop(kind)
        epoch, seq = held if kind == ACK else (self.epoch, self.last_applied or 0)
        number = self.report_next
        self.report_next = (number + 1) & NUMBER_MASK
        self.sent_time[number] = self.t
        self.sent_valid[number] = True
        self.last_release = self.cycle
        beat = pack(Message(kind, self.socket, 0, number, epoch, seq, inputs.average & 0xFFFF,
                            inputs.demand & 0xFFFF, lost=int(self.lost)))
        if self.socket == 0:
            self.to_coordinator.append(beat)
        else:
            self.enqueue(0, kind, beat)

    def lease_left(self) -> int:
        return (self.lease_end - self.t) & T_MASK

    def echo_end(self, message: Message) -> int | None:
        """The lease end that the echo gives, or None for an echo of no report since reset or enable."""
        if not self.sent_valid[message.number]:
            return None
        end = (self.sent_time[message.number] + (1 << message.lease)) & T_MASK
        ahead = (end - self.t) & T_MASK
        return end if 0 < ahead <= T_HALF else None

    def renew(self, message: Message) -> None:
        self.lease_len = message.lease
        end = self.echo_end(message)
        if end is None:
            return
        if not self.lease_live or (end - self.t) & T_MASK > self.lease_left():
            self.lease_end = end
            self.lease_live = True

    def member_take(self, beat: int, inputs: SbxInputs, events: list) -> None:
        message = unpack(beat)
        if message.kind == RESYNC and (message.epoch != self.epoch or not self.resynced):
            # a RESYNC is taken only with a live echo, and it sets the lease end even if earlier
            end = self.echo_end(message)
            if end is not None:
                self.epoch = message.epoch
                self.resynced = True
                self.next_seq = 0
                self.last_applied = None
                self.lease_len = message.lease
                self.lease_end = end
                self.lease_live = True
                # a JOIN still waiting for the spacing is no longer wanted once an epoch has started
                self.pending.pop(JOIN, None)
                events.append(("resync", beat))
        elif self.resynced and message.epoch == self.epoch:
            self.renew(message)
        if message.kind != GRANT:
            return

        if self.resynced and message.epoch == self.epoch and message.seq == self.next_seq and self.lease_live:
            # the first grant of an epoch can only lower the ceiling
            self.c_in = min(message.grant, self.c_in) if message.seq == 0 else message.grant
            # F_app stays within F_min to C_in, so a partly applied first grant keeps the floor below C_in
            self.f_app = max(F_MIN, min(message.floor, self.c_in))
            self.lost = False
            self.grants = min(self.grants + 1, COUNT_MAX)
            self.last_applied = message.seq
            self.next_seq = (message.seq + 1) & NUMBER_MASK
            events.append(("apply", beat))
            self.member_send(ACK, message.seq)
        elif message.epoch == self.epoch and self.last_applied is not None and message.seq == self.last_applied:
            events.append(("repeat", beat))
            self.member_send(ACK, message.seq)

    def member_cycle(self, inputs: SbxInputs, events: list) -> None:
        enabled = self.enable
        if not enabled:
            if self.enabled_q:
                self.c_in = self.f_app
                self.resynced = False
                self.lease_live = False
                self.pending.clear()
                if self.joined:
                    self.member_send(LEAVE)
                self.joined = False
            self.member_stage = None
            self.to_member.clear()
            self.member_release(inputs)
            return

        beat = self.member_stage
        self.member_stage = None
        if beat is not None:
            self.member_take(beat, inputs, events)

        if self.lease_live and self.t == self.lease_end:
            self.lease_live = False
            self.c_in = self.f_app
            self.lost = True
            self.lease_losses = min(self.lease_losses + 1, COUNT_MAX)
            events.append(("lease", "member"))

        boundary = self.t & ((1 << self.period) - 1) == 0
        if not self.enabled_q:
            # echoes of reports sent before the enable renew nothing
            self.sent_valid = [False] * 16
            self.joined = True
            self.member_send(JOIN)
        elif boundary:
            self.member_send(REPORT if self.resynced else JOIN)
        self.member_release(inputs)

    # ---- Coordinator ---------------------------------------------------------

    def coord_send(self, member: int, kind: int, grant: int = 0, floor: int = 0, seq: int = 0) -> int:
        entry = self.table[member]
        entry.lm = max(entry.lm, self.lease)
        beat = pack(Message(kind, 0, member, entry.report_no, entry.epoch, seq, grant=grant, floor=floor,
                            lease=self.lease))
        if member == 0:
            self.to_member.append(beat)
        else:
            self.enqueue(member, kind, beat)
        return beat

    def recount(self, member: int) -> None:
        entry = self.table[member]
        value = counted(entry)
        self.sk += value - entry.k
        entry.k = value

    def expire(self, entry: Entry) -> None:
        entry.fb = floor_bound(entry)
        entry.state = EXPIRED
        entry.o_valid = False
        entry.resync_pending = False

    def new_epoch(self, member: int, epoch: int, events: list) -> None:
        entry = self.table[member]
        # the later epoch in wrapping order; after reset or enable the stored one means nothing
        if entry.state != ABSENT and (epoch - entry.epoch) & NUMBER_MASK >= 8:
            epoch = entry.epoch
        entry.epoch = (epoch + 1) & NUMBER_MASK
        entry.seq = 0
        entry.state = SYNCING
        entry.a_valid = False
        entry.o_valid = False
        entry.resend = False
        entry.lm = 0
        entry.resync_pending = True
        entry.resync_retry = self.cycle + self.retry
        beat = self.coord_send(member, RESYNC)
        events.append(("epoch", member, entry.epoch))
        events.append(("resync_formed", member, beat))

    def coord_update(self, beat: int, events: list) -> None:
        """Cycle m+1 of a member message."""
        message = unpack(beat)
        member = message.src
        entry = self.table[member]
        if self.cycle <= D_LINK:
            return
        entry.demand = message.demand
        entry.average = message.average
        entry.report_no = message.number
        entry.t_r = self.cycle

        # a member that lost its lease is at its floor, so its A no longer holds; in SYNCING it is
        # counted at K_max already, and an expiry would restart the epoch with every report
        # only a REPORT counts, because an ACK with LOST can arrive after a later grant was applied
        if message.lost and entry.state == ACTIVE and message.kind == REPORT:
            self.lease_expiry(member, events)

        if message.kind == JOIN:
            if not (entry.state == SYNCING and entry.resync_pending):
                self.new_epoch(member, message.epoch, events)
        elif message.kind == REPORT:
            if entry.state in (ABSENT, EXPIRED):
                self.new_epoch(member, message.epoch, events)
        elif message.kind == ACK:
            if entry.o_valid and message.epoch == entry.epoch and message.seq == entry.o_seq:
                entry.a = entry.o_grant
                entry.af = entry.o_floor
                entry.a_valid = True
                entry.o_valid = False
                entry.state = ACTIVE
                entry.resend = message.seq == 0
        elif message.kind == LEAVE:
            if entry.state != ABSENT:
                self.expire(entry)

        if entry.state == SYNCING and entry.resync_pending and message.epoch == entry.epoch \
                and message.kind != JOIN:
            entry.resync_pending = False
        self.recount(member)

    def lease_expiry(self, member: int, events: list) -> None:
        self.expire(self.table[member])
        self.recount(member)
        self.lease_losses = min(self.lease_losses + 1, COUNT_MAX)
        events.append(("lease", "coordinator", member))

    def hold_raises(self) -> bool:
        if self.cycle >= self.hold:
            return False
        return any(self.table[member].state in (ABSENT, SYNCING) for member in range(self.count))

    def visit(self, member: int) -> tuple | None:
        """Cycle w of a grant visit; returns the beat to queue in w+1."""
        entry = self.table[member]
        target = self.targets[member]
        if entry.state in (SYNCING, ACTIVE) and not entry.o_valid \
                and (not entry.a_valid or target != entry.a or entry.resend):
            # the first grant of an epoch only brings the member to F_min; any other grant above A
            # raises the ceiling, even where the average holds K above it
            first = entry.state == SYNCING
            lower = first or target <= entry.a
            if lower or (not self.hold_raises() and self.sk - entry.k + max(entry.k, target) <= self.p_in):
                entry.o_valid = True
                entry.o_grant = F_MIN if first else target
                entry.o_seq = entry.seq
                entry.o_floor = F_MIN if first else self.floors[member]
                entry.resend = False
                entry.seq = (entry.seq + 1) & NUMBER_MASK
                entry.grant_retry = self.cycle + 1 + self.retry
                self.recount(member)
                return (member, GRANT)
        if entry.state == ABSENT:
            return None
        return (member, ECHO)

    def queue_visit(self, visit: tuple, events: list) -> None:
        member, kind = visit
        entry = self.table[member]
        if kind == GRANT:
            if not entry.o_valid:
                return
            beat = self.coord_send(member, GRANT, entry.o_grant, entry.o_floor, entry.o_seq)
            events.append(("grant_formed", member, beat))
        else:
            self.coord_send(member, ECHO)

    def coord_enable(self) -> None:
        for member, entry in enumerate(self.table):
            entry.state = ABSENT
            entry.a_valid = False
            entry.o_valid = False
            entry.resend = False
            entry.resync_pending = False
            entry.k = K_MAX if member < self.count else 0
        self.sk = K_MAX * self.count
        self.visits.clear()
        self.visit_beat = None
        self.fill_done = None

    def coord_cycle(self, events: list) -> None:
        self.update_busy = False
        if not self.enable:
            self.to_coordinator.clear()
            if self.enabled_q:
                for key in [key for key in self.queue if key[1] in COORDINATOR_TYPES]:
                    del self.queue[key]
                self.coord_stage = None
                self.to_coordinator.clear()
                self.visits.clear()
                self.visit_beat = None
                self.fill_done = None
            return
        if not self.enabled_q:
            self.coord_enable()
        now = self.cycle
        members = self.count

        # grant visit, which stalls behind a message of its member in m+1
        visit_result = None
        staged = self.coord_stage
        staged_member = (staged >> 51) & 3 if staged is not None else None
        self.update_busy = staged is not None
        visit_member = None
        if self.visits and staged is None:
            visit_member = self.visits.popleft()
            visit_result = self.visit(visit_member)

        # message update m+1
        self.coord_stage = None
        if staged is not None:
            self.coord_update(staged, events)

        # grant or echo beat of the previous visit
        if self.visit_beat is not None:
            self.queue_visit(self.visit_beat, events)
        self.visit_beat = visit_result

        # retransmission and lease timers
        for member in range(members):
            entry = self.table[member]
            if entry.state == SYNCING and entry.resync_pending and now >= entry.resync_retry:
                entry.resync_retry = now + self.retry
                beat = self.coord_send(member, RESYNC)
                events.append(("resync_formed", member, beat))
            if entry.o_valid and now >= entry.grant_retry:
                entry.grant_retry = now + self.retry
                self.retries = min(self.retries + 1, COUNT_MAX)
                beat = self.coord_send(member, GRANT, entry.o_grant, entry.o_floor, entry.o_seq)
                events.append(("grant_formed", member, beat))
            if entry.state in (SYNCING, ACTIVE) and now - entry.t_r >= (1 << entry.lm) + APPLY_TIME \
                    and member not in (staged_member, visit_member):
                self.lease_expiry(member, events)

        # water-fill
        if self.t & ((1 << self.period) - 1) == 0:
            demands = [self.table[member].demand for member in range(members)]
            self.fill_snapshot = (self.board, demands, self.floors[:members], self.caps[:members])
            self.fill_done = now + fill_cycles(members) - 1
        if self.fill_done is not None and now == self.fill_done:
            self.level, targets = water_fill(*self.fill_snapshot)
            self.targets = targets + [0] * (SOCKETS - members)
            self.visits = deque(range(members))
            self.fill_done = None

    def board_cycle(self) -> None:
        lower = not self.coordinator or (self.sk <= self.board and not self.update_busy)
        if self.board > self.p_in or (self.board < self.p_in and lower):
            self.p_in = self.board

    # ---- One clock cycle -----------------------------------------------------

    def step(self, inputs: SbxInputs) -> SbxOutputs:
        events = self.pending_events
        self.pending_events = []
        active = self.count > 1
        outputs = SbxOutputs(tx_valid=self.tx_beat is not None, tx_data=self.tx_beat or 0, rx_ready=True,
                             ceiling=self.c_in, active=active, events=events)
        if not active:
            self.cycle += 1
            self.t = (self.t + 1) & T_MASK
            return outputs
        if outputs.tx_valid and inputs.tx_ready:
            self.tx_beat = None

        # member and coordinator
        self.member_cycle(inputs, events)
        if self.socket == 0:
            self.coord_cycle(events)
            self.board_cycle()
        else:
            self.board_cycle()

        # input checks in the cycle the beat is taken
        taken = None
        if inputs.rx_valid and self.enable:
            reason = drop_reason(inputs.rx_data, self.socket, self.count)
            if reason is not None:
                self.dropped = min(self.dropped + 1, COUNT_MAX)
                events.append(("drop", reason))
            elif (inputs.rx_data >> 53) & 7 in COORDINATOR_TYPES:
                self.member_stage = inputs.rx_data
            else:
                taken = inputs.rx_data

        # internal path between the coordinator and its own member
        if self.enable and self.socket == 0:
            if self.to_member:
                self.member_stage = self.to_member.popleft()
            if taken is None and self.to_coordinator:
                taken = self.to_coordinator.popleft()
            self.coord_stage = taken

        if self.tx_beat is None and self.queue:
            _, self.tx_beat = self.queue.popitem(last=False)
        self.enabled_q = self.enable
        self.cycle += 1
        self.t = (self.t + 1) & T_MASK
        return outputs


# =============================================================================
# Link between the sockets
# =============================================================================


class Channel:
    """FIFO per ordered pair of sockets, with loss, corruption and a delay bound."""

    def __init__(self, count: int, generator: random.Random, drop: float = 0.0, corrupt: float = 0.0,
                 delay: tuple[int, int] = (1, D_LINK - 16)) -> None:
        self.count = count
        self.generator = generator
        self.drop = drop
        self.corrupt = corrupt
        self.delay = delay
        self.pairs = {(src, dst): deque() for src in range(count) for dst in range(count) if src != dst}
        self.last_due = {pair: 0 for pair in self.pairs}
        self.up = {pair: True for pair in self.pairs}
        self.pair_delay: dict[tuple[int, int], tuple[int, int]] = {}
        self.filter = None
        self.lost = self.corrupted = self.delivered = 0
        self.longest = 0

    def send(self, src: int, beat: int, now: int) -> None:
        dst = (beat >> 49) & 3
        pair = (src, dst)
        if pair not in self.pairs or not self.up[pair]:
            self.lost += 1
            return
        copies = 1
        if self.filter is not None:
            verdict = self.filter(src, dst, beat, now)
            if verdict == "drop":
                self.lost += 1
                return
            if verdict == "repeat":
                copies = 2
        if self.generator.random() < self.drop:
            self.lost += 1
            return
        if self.generator.random() < self.corrupt:
            for bit in self.generator.sample(range(64), self.generator.randint(1, 3)):
                beat ^= 1 << bit
            self.corrupted += 1
        for _ in range(copies):
            due = max(now + self.generator.randint(*self.pair_delay.get(pair, self.delay)), self.last_due[pair])
            self.last_due[pair] = due
            self.pairs[pair].append((due, beat, now))

    def inject(self, src: int, beat: int, due: int) -> None:
        """A beat put on the link by the bench, delivered in FIFO order from cycle due."""
        pair = (src, (beat >> 49) & 3)
        due = max(due, self.last_due[pair])
        self.last_due[pair] = due
        self.pairs[pair].append((due, beat, due))

    def deliver(self, dst: int, now: int) -> int | None:
        best = None
        for src in range(self.count):
            queue = self.pairs.get((src, dst))
            if queue and queue[0][0] <= now and (best is None or queue[0][0] < best[0][0]):
                best = queue
        if best is None:
            return None
        _, beat, sent = best.popleft()
        self.longest = max(self.longest, now - sent)
        if now - sent > D_LINK:
            raise AssertionError(f"link delivered a beat after {now - sent} cycles")
        self.delivered += 1
        return beat


# =============================================================================
# Sockets on one board
# =============================================================================


class InvariantError(AssertionError):
    pass


class SbxSystem:
    """Up to four sockets on a lossy link, with every invariant checked each cycle."""

    def __init__(self, count: int = 4, seed: int = 1, period: int = 10, lease: int = 12,
                 retry: int = RETRY_MIN, board: int = BOARD_RESET, floors: list[int] | None = None,
                 caps: list[int] | None = None, drop: float = 0.0, corrupt: float = 0.0,
                 delay: tuple[int, int] = (1, D_LINK - 16), stall: float = 0.0, smoothing: int = 10,
                 demands: list[int] | None = None, starts: list[int] | None = None, hold: int = HOLD) -> None:
        self.count = count
        self.generator = random.Random(seed)
        self.settings = dict(period=period, lease=lease, retry=retry, board=board,
                             floors=floors or [F_MIN] * count, caps=caps or [CAP_RESET] * count)
        self.sockets = [SbxSocket(index, count, hold) for index in range(count)]
        self.channel = Channel(count, self.generator, drop, corrupt, delay)
        self.stall = stall
        self.smoothing = smoothing
        self.demands = list(demands or [100 << 7] * count)
        self.averages = [F_MIN << 16] * count
        self.starts = starts or [0] * count
        self.now = 0
        self.running = [False] * count
        self.outputs: list[SbxOutputs | None] = [None] * count
        self.events: list[list] = [[] for _ in range(count)]
        self.averages_over = 0
        self.check_averages = False
        self.grant_beats: dict[int, tuple[int, int, int]] = {}
        self.last_formed: list[tuple[int, int, int]] = [(-1, -1, -1)] * count
        self.resync_beats: dict[int, int] = {}
        self.generation = [0] * count
        self.member_generation: list[int | None] = [None] * count
        self.member_expect = [0] * count
        self.applied: set[tuple[int, int, int]] = set()
        self.applies = [0] * count
        self.history: list[list[tuple[int, int]]] = [[] for _ in range(count)]
        self.invariant_checks = 0
        self.sk_bound = True
        self.log: list[tuple[int, int, tuple]] = []

    # ---- Setup ---------------------------------------------------------------

    def configure(self, index: int, enable: bool = True) -> None:
        sock = self.sockets[index]
        settings = self.settings
        if settings["period"] < sock.period:
            writes = [("SBX_PERIOD", settings["period"]), ("SBX_LEASE", settings["lease"])]
        else:
            writes = [("SBX_LEASE", settings["lease"]), ("SBX_PERIOD", settings["period"])]
        writes.append(("SBX_RETRY", settings["retry"]))
        for member, cap in enumerate(settings["caps"]):
            writes.append(("SBX_CAP", cap, member))
        if settings["board"] >= sock.board:
            writes.append(("SBX_BOARD", settings["board"]))
        for member, floor in enumerate(settings["floors"]):
            writes.append(("SBX_FLOOR", floor, member))
        if settings["board"] < sock.board:
            writes.append(("SBX_BOARD", settings["board"]))
        for write in writes:
            if not sock.write(*write):
                raise ValueError(f"refused setting {write}")
        if enable:
            sock.write("SBX_CTRL", 1)

    def reset(self, index: int, enable: bool = True) -> None:
        self.sockets[index].reset()
        self.configure(index, enable)
        self.member_generation[index] = None

    # ---- One cycle -----------------------------------------------------------

    def step(self) -> None:
        now = self.now
        for index, sock in enumerate(self.sockets):
            if not self.running[index] and now >= self.starts[index]:
                self.running[index] = True
                self.configure(index)
        for index, sock in enumerate(self.sockets):
            if not self.running[index]:
                self.outputs[index] = None
                continue
            beat = self.channel.deliver(index, now)
            ceiling = min(sock.c_in, self.demands[index])
            inputs = SbxInputs(rx_valid=beat is not None, rx_data=beat or 0,
                               tx_ready=self.generator.random() >= self.stall,
                               average=self.averages[index] >> 16, demand=self.demands[index])
            outputs = sock.step(inputs)
            self.outputs[index] = outputs
            if outputs.tx_valid and inputs.tx_ready:
                self.channel.send(index, outputs.tx_data, now)
            self.averages[index] += ((ceiling << 16) - self.averages[index]) >> self.smoothing
            self.events[index] = outputs.events
            for event in outputs.events:
                self.track(index, event)
                self.log.append((now, index, event))
        self.check()
        self.now = now + 1

    def run(self, cycles: int, until=None) -> int:
        for _ in range(cycles):
            self.step()
            if until is not None and until(self):
                break
        return self.now

    # ---- Grant bookkeeping ---------------------------------------------------

    def track(self, index: int, event: tuple) -> None:
        name = event[0]
        if name == "epoch":
            self.generation[event[1]] += 1
        elif name == "resync_formed":
            self.resync_beats[event[2]] = self.generation[event[1]]
        elif name == "grant_formed":
            # a retransmission keeps the serial number of its grant
            member = event[1]
            generation, seq = self.generation[member], unpack(event[2]).seq
            last_generation, last_seq, serial = self.last_formed[member]
            if (generation, seq) != (last_generation, last_seq):
                serial = serial + 1 if generation == last_generation else 0
            self.last_formed[member] = (generation, seq, serial)
            self.grant_beats[event[2]] = (generation, seq, serial)
        elif name == "resync":
            self.member_generation[index] = self.resync_beats.get(event[1])
            self.member_expect[index] = 0
        elif name == "apply":
            self.check_apply(index, event[1])

    def check_apply(self, index: int, beat: int) -> None:
        if beat not in self.grant_beats:
            raise InvariantError(f"socket {index} applied a grant that the coordinator never formed")
        generation, seq, serial = self.grant_beats[beat]
        if generation != self.member_generation[index]:
            raise InvariantError(f"socket {index} applied a grant of another epoch at cycle {self.now}")
        key = (index, generation, serial)
        if key in self.applied:
            raise InvariantError(f"socket {index} applied grant {seq} twice")
        if serial != self.member_expect[index]:
            raise InvariantError(f"socket {index} applied grant {seq} out of order at cycle {self.now}")
        self.applied.add(key)
        self.member_expect[index] = serial + 1
        self.applies[index] += 1
        self.history[index].append((self.now, unpack(beat).grant))

    # ---- Invariants ----------------------------------------------------------

    def check(self) -> None:
        coordinator = self.sockets[0]
        ceilings = [sock.c_in for sock in self.sockets]
        total = sum(ceilings)
        self.invariant_checks += 1
        if total > coordinator.p_in:
            raise InvariantError(f"cycle {self.now}: sum of C_in {total} above P_in {coordinator.p_in} "
                                 f"{ceilings} states {self.states()}")
        if coordinator.sk != sum(entry.k for entry in coordinator.table[:self.count]):
            raise InvariantError(f"cycle {self.now}: SK {coordinator.sk} disagrees with the table")
        if coordinator.sk < total:
            raise InvariantError(f"cycle {self.now}: SK {coordinator.sk} below the sum of C_in {total}")
        entries = coordinator.table[:self.count]
        granted = sum(max(entry.a, entry.o_grant if entry.o_valid else 0) for entry in entries)
        if self.sk_bound and coordinator.enable and all(entry.state == ACTIVE for entry in entries) \
                and granted > coordinator.p_in:
            raise InvariantError(f"cycle {self.now}: grants {granted} above P_in {coordinator.p_in}")
        for index, sock in enumerate(self.sockets):
            if sock.c_in < F_MIN or sock.c_in < sock.f_app:
                raise InvariantError(f"cycle {self.now}: socket {index} C_in {sock.c_in} below its floor")
        if self.check_averages:
            average_total = sum(average >> 16 for average in self.averages)
            if average_total > coordinator.board:
                self.averages_over += 1

    def states(self) -> list[str]:
        return [STATE_NAMES[entry.state] for entry in self.sockets[0].table[:self.count]]

    def settled(self) -> bool:
        """Every member ACTIVE at the target of the present demands, with nothing outstanding."""
        coordinator = self.sockets[0]
        members = self.count
        _, targets = water_fill(coordinator.board, self.demands, coordinator.floors[:members],
                                coordinator.caps[:members])
        return all(entry.state == ACTIVE and not entry.o_valid and entry.a == target == sock.c_in
                   for entry, target, sock in zip(coordinator.table, targets, self.sockets))
