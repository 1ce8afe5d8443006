# =============================================================================
# sbx_bench.py : four-socket exchange bench, link and checks
# =============================================================================

from __future__ import annotations

import os
import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
if str(DV / "model") not in sys.path:
    sys.path.insert(0, str(DV / "model"))

from pmc_model import sbx  # noqa: E402
from pmc_model.sbx import (ABSENT, ACK, ACTIVE, ECHO, EXPIRED, F_MIN, GRANT, JOIN, K_MAX,  # noqa: E402
                           LEAVE, REPORT, RESYNC, SOCKETS, SYNCING, Channel, Message, SbxInputs, SbxSocket,
                           pack, unpack, water_fill)

WATT        = 1 << 7
BEAT_MASK   = (1 << 64) - 1
TX_SLACK    = int(os.environ.get("PMC_SBX_TX_SLACK", "8"))
INTERNAL_SLACK = int(os.environ.get("PMC_SBX_INTERNAL_SLACK", "2"))
TRACE = os.environ.get("PMC_SBX_TRACE", "0") == "1"
ENABLE_LAG = int(os.environ.get("PMC_SBX_ENABLE_LAG", "1"))
STATUS_SLACK = int(os.environ.get("PMC_SBX_STATUS_SLACK", "3"))

# ---- Packed layouts of pmc_sbx_pkg, most significant field first ------------------

CFG_FIELDS = [("enable", 1), ("period", 5), ("retry", 16), ("lease", 5), ("board", 18),
              ("floor", 64), ("cap", 64), ("clear", 1)]
SOCKET_STATUS_FIELDS = [("state", 2), ("epoch", 4), ("seq", 4), ("acked", 16), ("outstanding", 1),
                        ("outstanding_grant", 16), ("counted", 16), ("demand", 16), ("average", 16)]
SOCKET_STATUS_W = sum(width for _, width in SOCKET_STATUS_FIELDS)
STATUS_FIELDS = [("active", 1), ("coordinator", 1), ("socket", 2), ("count", 3), ("board_in_force", 18),
                 ("sockets", SOCKETS * SOCKET_STATUS_W), ("ceiling", 16), ("floor", 16), ("resynced", 1),
                 ("lease_live", 1), ("lost", 1), ("epoch", 4), ("next_seq", 4), ("report_no", 4),
                 ("grants", 32), ("retries", 32), ("dropped", 32), ("lease_losses", 32),
                 ("lease_event", 1), ("drop_event", 1)]
CFG_W = sum(width for _, width in CFG_FIELDS)
STATUS_W = sum(width for _, width in STATUS_FIELDS)

MEMBER_KEYS = ("active", "coordinator", "socket", "count", "board_in_force", "ceiling", "floor", "resynced",
               "lease_live", "lost", "epoch", "next_seq", "report_no", "grants", "retries", "dropped",
               "lease_losses")


def pack_fields(fields: list[tuple[str, int]], values: dict) -> int:
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def unpack_fields(fields: list[tuple[str, int]], word: int) -> dict:
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_array(values: list[int], width: int) -> int:
    """A packed array [N-1:0], element 0 in the low bits."""
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpack_array(word: int, width: int, count: int) -> list[int]:
    return [(word >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def decode_status(word: int) -> dict:
    status = unpack_fields(STATUS_FIELDS, word)
    status["sockets"] = [unpack_fields(SOCKET_STATUS_FIELDS, item)
                         for item in unpack_array(status["sockets"], SOCKET_STATUS_W, SOCKETS)]
    return status


def describe(beat: int) -> str:
    message = unpack(beat)
    name = sbx.TYPE_NAMES[message.kind]
    if message.kind in sbx.COORDINATOR_TYPES:
        body = (f"echo {message.number} epoch {message.epoch} seq {message.seq} grant {message.grant} "
                f"floor {message.floor} lease {message.lease}")
    else:
        body = (f"report {message.number} epoch {message.epoch} seq {message.seq} avg {message.average} "
                f"demand {message.demand} lost {message.lost}")
    crc = "" if sbx.drop_reason(beat, message.dst, 4) != sbx.DROP_CRC else " badcrc"
    return f"{name} {message.src}->{message.dst} {body}{crc}"


# =============================================================================
# Settings and the model's view of the status
# =============================================================================


@dataclass
class Settings:
    enable: int = 1
    period: int = 10
    retry: int = sbx.RETRY_MIN
    lease: int = 12
    board: int = 500 * WATT
    floors: list = field(default_factory=lambda: [F_MIN] * SOCKETS)
    caps: list = field(default_factory=lambda: [sbx.CAP_RESET] * SOCKETS)
    clear: int = 0

    def pack(self) -> int:
        return pack_fields(CFG_FIELDS, dict(enable=self.enable, period=self.period, retry=self.retry,
                                            lease=self.lease, board=self.board,
                                            floor=pack_array(self.floors, 16), cap=pack_array(self.caps, 16),
                                            clear=self.clear))

    def apply(self, model: SbxSocket) -> None:
        model.enable = bool(self.enable)
        model.period = self.period
        model.retry = self.retry
        model.lease = self.lease
        model.board = self.board
        model.floors = list(self.floors)
        model.caps = list(self.caps)
        if self.clear:
            model.clear_counts()


def model_status(model: SbxSocket) -> dict:
    members = [dict(state=entry.state, epoch=entry.epoch, seq=entry.seq, acked=entry.a,
                    outstanding=int(entry.o_valid), outstanding_grant=entry.o_grant, counted=entry.k,
                    demand=entry.demand, average=entry.average) for entry in model.table]
    return dict(active=int(model.count > 1), coordinator=int(model.coordinator), socket=model.socket,
                count=model.count_strap & 7, board_in_force=model.p_in, sockets=members, ceiling=model.c_in,
                floor=model.f_app, resynced=int(model.resynced), lease_live=int(model.lease_live),
                lost=int(model.lost), epoch=model.epoch, next_seq=model.next_seq, report_no=model.report_next,
                grants=model.grants, retries=model.retries, dropped=model.dropped,
                lease_losses=model.lease_losses)


def compared_fields(model: SbxSocket, status: dict) -> dict:
    """The status fields that the specification defines, keyed by name, from either side."""
    fields = {key: status[key] for key in MEMBER_KEYS}
    if model.coordinator:
        for member in range(model.count):
            entry = model.table[member]
            item = status["sockets"][member]
            prefix = f"sockets[{member}]."
            fields[prefix + "state"] = item["state"]
            fields[prefix + "counted"] = item["counted"]
            fields[prefix + "outstanding"] = item["outstanding"]
            if entry.state != ABSENT:
                fields[prefix + "epoch"] = item["epoch"]
                fields[prefix + "seq"] = item["seq"]
                fields[prefix + "demand"] = item["demand"]
                fields[prefix + "average"] = item["average"]
            if entry.state == ACTIVE:
                fields[prefix + "acked"] = item["acked"]
            if entry.o_valid:
                fields[prefix + "outstanding_grant"] = item["outstanding_grant"]
    return fields


# =============================================================================
# Observed outputs of one socket
# =============================================================================


@dataclass
class Observed:
    tx_valid: int
    tx_data: int
    ceiling: int
    active: int
    status: dict


class BenchError(AssertionError):
    pass


# =============================================================================
# Board: the link, the lockstep models and the checks
# =============================================================================


class Board:
    """Four sockets on a lossy link; the DUT adapter supplies one cycle of outputs at a time."""

    def __init__(self, dut, count: int = 4, seed: int = 1, settings: Settings | None = None,
                 drop: float = 0.0, corrupt: float = 0.0, delay: tuple[int, int] = (1, 300),
                 stall: float = 0.0, demands: list[int] | None = None, smoothing: int | None = None,
                 running: list[int] | None = None) -> None:
        self.dut = dut
        self.count = count
        self.generator = random.Random(seed)
        self.settings = [Settings() if settings is None else Settings(**vars(settings)) for _ in range(SOCKETS)]
        for item in self.settings:
            item.floors = list(item.floors)
            item.caps = list(item.caps)
        self.channel = Channel(SOCKETS, self.generator, drop, corrupt, delay)
        self.stall = stall
        self.demands = list(demands or [100 * WATT] * SOCKETS) + [0] * (SOCKETS - len(demands or []))
        self.demands = self.demands[:SOCKETS]
        self.smoothing = smoothing
        self.fixed_averages = [F_MIN] * SOCKETS
        self.averages = [F_MIN << 16] * SOCKETS
        self.running = set(range(count) if running is None else running)
        self.models = [SbxSocket(index, count) for index in range(SOCKETS)]
        self.reset_left = [0 if index in self.running else -1 for index in range(SOCKETS)]
        self.waiting: list[int | None] = [None] * SOCKETS
        self.now = 0
        self.observed: list[Observed | None] = [None] * SOCKETS
        self.log: list[tuple[int, int, tuple]] = []
        self.model_tx = [deque() for _ in range(SOCKETS)]
        self.rtl_tx = [deque() for _ in range(SOCKETS)]
        self.sent: list[tuple[int, int, int]] = []
        self.delivered = [deque(maxlen=8) for _ in range(SOCKETS)]
        self.sampled = [deque(maxlen=2 * TX_SLACK + 4) for _ in range(SOCKETS)]
        self.last_sent: list[int | None] = [None] * SOCKETS
        self.last_number = [0] * SOCKETS
        self.spacings = [deque(maxlen=4 * TX_SLACK + 8) for _ in range(SOCKETS)]
        self.presented: list[int | None] = [None] * SOCKETS
        self.own_report = 0
        self.own_formed: dict[int, int] = {}
        self.own_released: set[int] = set()
        self.enables = [deque([1] * (ENABLE_LAG + 1), maxlen=ENABLE_LAG + 1) for _ in range(SOCKETS)]
        self.mismatch = [dict() for _ in range(SOCKETS)]
        self.trackers = [ApplyTracker(index) for index in range(SOCKETS)]
        self.formed_grants: set[int] = set()
        self.checks = 0
        self.before: list[dict | None] = [None] * SOCKETS
        self.averages_over = 0
        self.check_averages = False

    # ---- Stimulus ------------------------------------------------------------

    def set_all(self, **values) -> None:
        for item in self.settings:
            for name, value in values.items():
                setattr(item, name, list(value) if isinstance(value, list) else value)

    def enable(self, index: int, on: bool) -> None:
        self.settings[index].enable = int(on)

    def reset(self, index: int, cycles: int = 4) -> None:
        """Hold one socket in reset for some cycles while the others run."""
        self.reset_left[index] = cycles

    def inject(self, src: int, dst: int, beat: int, due: int) -> None:
        """Put a beat on the link from src to dst whatever its own SRC and DST fields hold."""
        pair = (src, dst)
        due = max(due, self.channel.last_due[pair])
        self.channel.last_due[pair] = due
        self.channel.pairs[pair].append((due, beat, due))

    def average_of(self, index: int) -> int:
        # socket 0 reports inside the unit at times the bench cannot see, so its inputs hold still
        if self.smoothing is None or index == 0:
            return self.fixed_averages[index]
        return self.averages[index] >> 16

    def in_reset(self, index: int) -> bool:
        return self.reset_left[index] != 0

    # ---- One cycle -------------------------------------------------------------

    def inputs(self) -> list[SbxInputs | None]:
        now = self.now
        inputs: list[SbxInputs | None] = []
        for index in range(SOCKETS):
            # the link offers a beat until the socket leaves reset and takes it
            beat = self.waiting[index]
            if beat is None:
                beat = self.channel.deliver(index, now)
            if self.in_reset(index):
                self.waiting[index] = beat
                inputs.append(None)
                continue
            self.waiting[index] = None
            if beat is not None:
                self.delivered[index].append((now, beat))
            ready = self.generator.random() >= self.stall
            inputs.append(SbxInputs(rx_valid=beat is not None, rx_data=beat or 0, tx_ready=ready,
                                    average=self.average_of(index), demand=self.demands[index]))
            self.sampled[index].append((now, self.average_of(index), self.demands[index]))
        return inputs

    def cycle(self, inputs: list[SbxInputs | None], observed: list[Observed | None], rx_ready: list[int]) -> None:
        """Check one cycle of outputs against the models and the invariants, then step."""
        now = self.now
        self.observed = observed
        for index in range(SOCKETS):
            if inputs[index] is None:
                if rx_ready[index]:
                    self.fail(index, "rx_tready_o high in reset")
                continue
            if not rx_ready[index]:
                self.fail(index, "rx_tready_o low after reset")
            model = self.models[index]
            self.settings[index].apply(model)
            self.enables[index].append(self.settings[index].enable)
            model.enable = bool(self.enables[index][0])
            before = model_status(model)
            self.before[index] = before
            self.spacings[index].append((now, model.spacing()))
            fields = compared_fields(model, before)
            outputs = model.step(inputs[index])
            seen = observed[index]
            self.compare(index, model, outputs, fields, seen)
            ready = inputs[index].tx_ready
            if outputs.tx_valid and ready:
                self.model_tx[index].append((now, outputs.tx_data))
            if seen.tx_valid and self.presented[index] is None:
                self.presented[index] = now
            if seen.tx_valid and ready:
                self.rtl_tx[index].append((self.presented[index], seen.tx_data))
                self.presented[index] = None
                self.sent.append((now, index, seen.tx_data))
                if index == 0 and unpack(seen.tx_data).kind == GRANT:
                    self.formed_grants.add(seen.tx_data)
                self.channel.send(index, seen.tx_data, now)
            self.match_tx(index)
            for event in outputs.events:
                self.log.append((now, index, event))
            if index == 0:
                self.own_member_sent(model, before, seen)
        self.invariants(inputs)
        for index in range(SOCKETS):
            if inputs[index] is not None:
                self.trackers[index].cycle(self, observed[index].status)
            seen = observed[index]
            if self.smoothing is not None and seen is not None:
                ceiling = min(seen.ceiling, self.demands[index])
                self.averages[index] += ((ceiling << 16) - self.averages[index]) >> self.smoothing
        if self.check_averages:
            if sum(self.averages[member] >> 16 for member in range(self.count)) > self.settings[0].board:
                self.averages_over += 1
        for item in self.settings:
            item.clear = 0
        self.advance_resets()
        self.checks += 1
        self.now = now + 1

    def advance_resets(self) -> None:
        for index in range(SOCKETS):
            if self.reset_left[index] > 0:
                self.reset_left[index] -= 1
                if self.reset_left[index] == 0:
                    self.models[index] = SbxSocket(index, self.count)
                    # the unit's settings register leaves reset with ENABLE clear
                    self.enables[index] = deque([0] * (ENABLE_LAG + 1), maxlen=ENABLE_LAG + 1)
                    self.trackers[index].restart()
                    self.mismatch[index].clear()
                    self.model_tx[index].clear()
                    self.rtl_tx[index].clear()
                    self.last_sent[index] = None
                    self.presented[index] = None
                    if index == 0:
                        self.own_report = 0
                        self.own_formed.clear()
                        self.own_released.clear()

    # ---- Comparison ------------------------------------------------------------

    def fail(self, index: int, text: str) -> None:
        if TRACE:
            for index_ in range(SOCKETS):
                print(f"unmatched {index_}: model {[(c, describe(b)) for c, b in self.model_tx[index_]]} "
                      f"rtl {[(c, describe(b)) for c, b in self.rtl_tx[index_]]}")
                print(f"delivered {index_}: {[(c, describe(b)) for c, b in self.delivered[index_]]}")
        recent = [f"{cycle}:{where}:{event[0]}" for cycle, where, event in self.log[-12:]]
        raise BenchError(f"cycle {self.now}: socket {index}: {text} (recent model events {recent})")

    def compare(self, index: int, model: SbxSocket, outputs, fields: dict, seen: Observed) -> None:
        if seen.active != int(outputs.active):
            self.fail(index, f"active_o {seen.active}, model {int(outputs.active)}")
        counts = self.mismatch[index]
        if outputs.active and seen.ceiling != outputs.ceiling:
            # the path from the coordinator to its own member has no latency in the specification
            counts["ceiling_o"] = counts.get("ceiling_o", 0) + 1
            if index != 0 or counts["ceiling_o"] > INTERNAL_SLACK:
                self.fail(index, f"ceiling_o {seen.ceiling}, model {outputs.ceiling} for {counts['ceiling_o']} cycles")
        else:
            counts.pop("ceiling_o", None)
        if not outputs.active and seen.tx_valid:
            self.fail(index, f"count of one but sent {describe(seen.tx_data)}")
        got = compared_fields(model, seen.status)
        # the status may show the count strap as wired or as taken, which the specification leaves open
        if got["count"] == sbx.strap_count(fields["count"]):
            got["count"] = fields["count"]
        for key, want in fields.items():
            if got.get(key) != want:
                counts[key] = counts.get(key, 0) + 1
                if counts[key] > STATUS_SLACK:
                    self.fail(index, f"status {key} {got.get(key)}, model {want} for {counts[key]} cycles")
            else:
                counts.pop(key, None)

    def match_tx(self, index: int) -> None:
        """Pair the beats of both sides; the output queue's order between kinds is left to the unit,
        so beats due together may leave in either order."""
        model_tx, rtl_tx = self.model_tx[index], self.rtl_tx[index]
        for rtl_item in list(rtl_tx):
            rtl_cycle, rtl_beat = rtl_item
            for model_item in model_tx:
                model_cycle, model_beat = model_item
                if abs(model_cycle - rtl_cycle) <= TX_SLACK and self.same_beat(index, model_beat, rtl_beat,
                                                                                  rtl_cycle):
                    if TRACE:
                        print(f"tx {index}: model {model_cycle} rtl {rtl_cycle} {describe(rtl_beat)}")
                    model_tx.remove(model_item)
                    rtl_tx.remove(rtl_item)
                    if index != 0:
                        self.member_sent(index, rtl_beat, rtl_cycle)
                    break
        late = self.now - TX_SLACK
        if rtl_tx and rtl_tx[0][0] < late:
            rtl_cycle, rtl_beat = rtl_tx[0]
            if model_tx:
                self.fail(index, f"sent {describe(rtl_beat)} at {rtl_cycle}, model {describe(model_tx[0][1])} "
                                 f"at {model_tx[0][0]}")
            self.fail(index, f"sent {describe(rtl_beat)} at {rtl_cycle}, model nothing")
        if model_tx and model_tx[0][0] < late:
            self.fail(index, f"sent nothing, model {describe(model_tx[0][1])} at {model_tx[0][0]}")

    def same_beat(self, index: int, model_beat: int, rtl_beat: int, rtl_cycle: int) -> bool:
        """Equal beats, except that a member message may sample its inputs in any of the last cycles."""
        if model_beat == rtl_beat:
            return True
        if unpack(rtl_beat).kind not in sbx.MEMBER_TYPES:
            return False
        inputs_mask = ((1 << 32) - 1) << 13
        body = (1 << 56) - 1
        if (model_beat ^ rtl_beat) & body & ~inputs_mask:
            return False
        message = unpack(rtl_beat)
        return any((message.average, message.demand) == (average, demand)
                   for cycle, average, demand in self.sampled[index] if cycle <= rtl_cycle)

    def own_member_sent(self, model: SbxSocket, before: dict, seen: Observed) -> None:
        """Socket 0's member talks to its coordinator inside the unit, so the cycle it forms a message
        is taken from its report number in the status, which steps in the cycle after."""
        if seen.status["report_no"] != self.own_report:
            self.own_report = seen.status["report_no"]
            self.own_formed[(self.own_report - 1) & 0xF] = self.now - 1
        if model.report_next != before["report_no"]:
            self.own_released.add(before["report_no"])
        for number in [number for number in self.own_released if number in self.own_formed]:
            cycle = self.own_formed.pop(number)
            self.own_released.discard(number)
            self.member_sent(0, pack(Message(JOIN, 0, 0, number)), cycle + 1)

    def member_sent(self, index: int, beat: int, cycle: int) -> None:
        """A member times its lease and its spacing from the cycle it forms a message, one before the
        beat shows on the output, and the unit sets that cycle within the spacing rule."""
        model = self.models[index]
        ago = self.now - (cycle - 1)
        # the spacing in force when the later message was formed
        spacing = min((value for when, value in self.spacings[index] if when == cycle - 1),
                      default=min(value for _, value in self.spacings[index]))
        previous = self.last_sent[index]
        if previous is not None and cycle - previous < spacing:
            self.fail(index, f"two messages {cycle - previous} cycles apart, below the spacing {spacing}")
        number = unpack(beat).number
        if previous is not None and number != (self.last_number[index] + 1) & 0xF:
            self.fail(index, f"report number {number} after {self.last_number[index]}")
        self.last_sent[index] = cycle
        self.last_number[index] = number
        model.sent_time[number] = (model.t - 1 - ago) & sbx.T_MASK
        model.last_release = model.cycle - 1 - ago

    # ---- Invariants --------------------------------------------------------------

    def invariants(self, inputs: list[SbxInputs | None]) -> None:
        if sbx.strap_count(self.count) < 2 or inputs[0] is None:
            return
        members = range(self.count)
        ceilings = [F_MIN if inputs[index] is None else self.observed[index].ceiling for index in members]
        coordinator = self.observed[0].status
        p_in = coordinator["board_in_force"]
        total = sum(ceilings)
        if total > p_in:
            self.fail(0, f"sum of ceilings {total} {ceilings} above P_in {p_in}")
        entries = coordinator["sockets"][:self.count]
        sk = sum(entry["counted"] for entry in entries)
        if sk < total:
            self.fail(0, f"SK {sk} below the sum of ceilings {total} {ceilings}")
        granted = sum(max(entry["acked"], entry["outstanding_grant"] if entry["outstanding"] else 0)
                      for entry in entries)
        if self.settings[0].enable and all(entry["state"] == ACTIVE for entry in entries) and granted > p_in:
            self.fail(0, f"acknowledged and outstanding grants {granted} above P_in {p_in} with every member "
                         f"active")
        for index in members:
            if inputs[index] is None:
                continue
            status = self.observed[index].status
            if ceilings[index] < F_MIN:
                self.fail(index, f"ceiling {ceilings[index]} below F_min")
            if ceilings[index] < status["floor"]:
                self.fail(index, f"ceiling {ceilings[index]} below its floor {status['floor']}")

    # ---- Queries for the tests -----------------------------------------------------

    def states(self) -> list[int]:
        return [entry.state for entry in self.models[0].table[:self.count]]

    def targets(self) -> list[int]:
        coordinator = self.models[0]
        settings = self.settings[0]
        _, targets = water_fill(settings.board, self.demands[:self.count], settings.floors[:self.count],
                                settings.caps[:self.count])
        return targets

    def settled(self) -> bool:
        coordinator = self.models[0]
        return all(entry.state == ACTIVE and not entry.o_valid and entry.a == target == model.c_in
                   for entry, target, model in zip(coordinator.table, self.targets(), self.models))

    def events(self, name: str, index: int | None = None, since: int = 0) -> list:
        return [(cycle, where, event) for cycle, where, event in self.log
                if event[0] == name and cycle >= since and (index is None or where == index)]

    def ceilings(self) -> list[int]:
        return [self.observed[index].ceiling for index in range(self.count)]

    async def run(self, cycles: int, until=None) -> int:
        for _ in range(cycles):
            await self.dut.tick(self)
            if until is not None and until(self):
                break
        return self.now

    async def settle(self, limit: int = 40 * 1024) -> int:
        start = self.now
        await self.run(limit, until=lambda board: board.settled())
        if not self.settled():
            raise BenchError(f"not settled after {self.now - start} cycles, states {self.states()}, "
                             f"ceilings {self.ceilings()}, targets {self.targets()}")
        return self.now

    async def finish(self) -> None:
        """Checks at the end of a test: every beat matched and the checks ran each cycle."""
        await self.run(TX_SLACK + 2)
        for index in range(SOCKETS):
            self.match_tx(index)
            if self.model_tx[index]:
                self.fail(index, f"sent nothing at the end, model {describe(self.model_tx[index][0][1])}")
            if self.rtl_tx[index]:
                self.fail(index, f"sent {describe(self.rtl_tx[index][0][1])} at the end, model nothing")
        if self.checks != self.now:
            raise BenchError(f"{self.checks} checked cycles of {self.now}")


# =============================================================================
# Grant applications seen at one member
# =============================================================================


class ApplyTracker:
    """No grant applied twice, out of order or from another epoch, from the unit's own status."""

    def __init__(self, index: int) -> None:
        self.index = index
        self.applies = 0
        self.restart()

    def restart(self) -> None:
        self.generation = getattr(self, "generation", 0) + 1
        self.resynced = 0
        self.epoch = None
        self.grants = 0
        self.expect = 0
        self.last: tuple[int, int] | None = None

    def cycle(self, board: Board, status: dict) -> None:
        if status["resynced"] and (not self.resynced or status["epoch"] != self.epoch):
            self.generation += 1
            self.expect = 0
        self.resynced = status["resynced"]
        self.epoch = status["epoch"]
        grants = status["grants"]
        if grants < self.grants:
            self.grants = grants
        if grants == self.grants:
            return
        if grants != self.grants + 1:
            board.fail(self.index, f"grant count went from {self.grants} to {grants} in one cycle")
        self.grants = grants
        self.applies += 1
        seq = (status["next_seq"] - 1) & 0xF
        if (self.generation, seq) == self.last:
            board.fail(self.index, f"grant {seq} of epoch {status['epoch']} applied twice")
        if seq != self.expect:
            board.fail(self.index, f"grant {seq} applied where {self.expect} was next")
        self.last = (self.generation, seq)
        self.expect = (seq + 1) & 0xF
        if self.index == 0:
            return
        recent = [beat for cycle, beat in board.delivered[self.index]
                  if board.now - 4 <= cycle < board.now and unpack(beat).kind == GRANT]
        match = [beat for beat in recent if unpack(beat).epoch == status["epoch"] and unpack(beat).seq == seq]
        if not match:
            board.fail(self.index, f"applied grant {seq} of epoch {status['epoch']} with no such grant delivered")
        if match[-1] not in board.formed_grants:
            board.fail(self.index, f"applied {describe(match[-1])}, which the coordinator never sent")


# =============================================================================
# The model as a stand-in DUT, for checking the bench alone
# =============================================================================


class TwinDut:
    """A second copy of the model behind the DUT interface; mutate sets a known fault."""

    def __init__(self, mutate: str | None = None) -> None:
        self.twins: list[SbxSocket] | None = None
        self.mutate = mutate

    async def tick(self, board: Board) -> None:
        if self.twins is None:
            self.twins = [SbxSocket(index, board.count) for index in range(SOCKETS)]
        inputs = board.inputs()
        observed = []
        for index in range(SOCKETS):
            if inputs[index] is None:
                self.twins[index] = SbxSocket(index, board.count)
                observed.append(None)
                continue
            twin = self.twins[index]
            board.settings[index].apply(twin)
            status = model_status(twin)
            outputs = twin.step(inputs[index])
            if self.mutate == "no_ack" and index == 1 and outputs.tx_valid and unpack(outputs.tx_data).kind == ACK:
                outputs.tx_valid = False
            if self.mutate == "ceiling_late" and index == 2 and board.now > 3000:
                outputs.ceiling = status["ceiling"] + 1
            observed.append(Observed(int(outputs.tx_valid), outputs.tx_data, outputs.ceiling,
                                     int(outputs.active), status))
        board.cycle(inputs, observed, [int(item is not None) for item in inputs])
