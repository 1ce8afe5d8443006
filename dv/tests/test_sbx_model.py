# =============================================================================
# test_sbx_model.py : socket budget exchange model and its board simulation
# =============================================================================

from __future__ import annotations

import random
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from pmc_model import sbx  # noqa: E402
from pmc_model.sbx import (ACK, ACTIVE, D_LINK, ECHO, EXPIRED, F_MIN, GRANT, JOIN, K_MAX, LEAVE,  # noqa: E402
                           REPORT, RESYNC, SYNCING, Message, SbxInputs, SbxSocket, SbxSystem, crc8, pack,
                           unpack, water_fill)

WATT   = 1 << 7
PERIOD = 1 << 10
BOUND  = 2 * PERIOD + 2 * D_LINK


def watts(values: list[int]) -> list[int]:
    return [value * WATT for value in values]


def settle(sim: SbxSystem, limit: int = 40 * PERIOD) -> int:
    start = sim.now
    sim.run(limit, until=lambda system: system.settled())
    assert sim.settled(), f"not settled after {sim.now - start} cycles, states {sim.states()}"
    return sim.now


def events_of(sim: SbxSystem, name: str, index: int | None = None, since: int = 0) -> list:
    return [(cycle, where, event) for cycle, where, event in sim.log
            if event[0] == name and cycle >= since and (index is None or where == index)]


def field(beat: int, high: int, low: int) -> int:
    return (beat >> low) & ((1 << (high - low + 1)) - 1)


# =============================================================================
# CRC and message layout
# =============================================================================


def division_crc(data: int, bits: int = 56) -> int:
    """Remainder of data * x^8 modulo x^8 + x^2 + x + 1, by long division."""
    remainder = data << 8
    for bit in range(bits + 7, 7, -1):
        if (remainder >> bit) & 1:
            remainder ^= 0x107 << (bit - 8)
    return remainder


def byte_crc(data: bytes) -> int:
    crc = 0
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


def test_crc_known_values():
    """Remainders of x^8, x^9, x^15 and x^16 worked by hand, then two independent references."""
    assert crc8(0) == 0
    assert crc8(1) == 0x07
    assert crc8(2) == 0x0E
    assert crc8(0x80) == 0x89
    assert crc8(0x100) == 0x15
    assert crc8(0x101) == 0x12

    # the byte-wise reference gives the published check value of this polynomial
    assert byte_crc(b"123456789") == 0xF4
    assert crc8(int.from_bytes(b"1234567", "big")) == byte_crc(b"1234567")
    generator = random.Random(3)
    for _ in range(2000):
        data = generator.getrandbits(56)
        assert crc8(data) == division_crc(data) == byte_crc(data.to_bytes(7, "big"))


def test_member_message_layout():
    message = Message(REPORT, src=2, dst=0, number=0xB, epoch=0x5, seq=0xC, average=0x1234, demand=0xBEEF)
    beat = pack(message)
    assert field(beat, 55, 53) == 3
    assert field(beat, 52, 51) == 2
    assert field(beat, 50, 49) == 0
    assert field(beat, 48, 45) == 0xB
    assert field(beat, 44, 29) == 0x1234
    assert field(beat, 28, 13) == 0xBEEF
    assert field(beat, 12, 9) == 0x5
    assert field(beat, 8, 5) == 0xC
    assert field(beat, 4, 0) == 0
    assert field(beat, 63, 56) == division_crc(field(beat, 55, 0))
    assert unpack(beat) == message
    message.lost = 1
    beat = pack(message)
    assert field(beat, 4, 0) == 0x10
    assert unpack(beat) == message


def test_coordinator_message_layout():
    message = Message(GRANT, src=0, dst=3, number=0x9, epoch=0xE, seq=0x3, grant=0xA5A5, floor=0x0280, lease=23)
    beat = pack(message)
    assert field(beat, 55, 53) == 6
    assert field(beat, 52, 51) == 0
    assert field(beat, 50, 49) == 3
    assert field(beat, 48, 45) == 0x9
    assert field(beat, 44, 41) == 0xE
    assert field(beat, 40, 37) == 0x3
    assert field(beat, 36, 21) == 0xA5A5
    assert field(beat, 20, 5) == 0x0280
    assert field(beat, 4, 0) == 23
    assert field(beat, 63, 56) == division_crc(field(beat, 55, 0))
    assert unpack(beat) == message


# =============================================================================
# Receive checks
# =============================================================================


def enabled_socket(socket: int, count: int = 4) -> SbxSocket:
    unit = SbxSocket(socket, count)
    assert unit.write("SBX_PERIOD", 10)
    assert unit.write("SBX_LEASE", 12)
    assert unit.write("SBX_CTRL", 1)
    unit.step(SbxInputs())
    return unit


def offer(unit: SbxSocket, beat: int) -> list:
    return unit.step(SbxInputs(rx_valid=True, rx_data=beat)).events


def with_crc(body: int) -> int:
    return crc8(body) << 56 | body


@pytest.mark.parametrize("socket, beat, reason", [
    (1, pack(Message(GRANT, 0, 1, epoch=1)) ^ (1 << 60), "crc"),
    (1, pack(Message(GRANT, 0, 1, epoch=1)) ^ (1 << 7), "crc"),
    (1, pack(Message(ECHO, 0, 2)), "dst"),
    (0, pack(Message(REPORT, 1, 3)), "dst"),
    (1, with_crc(0 << 53 | 0 << 51 | 1 << 49), "type"),
    (0, with_crc(0 << 53 | 2 << 51 | 0 << 49), "type"),
    (1, pack(Message(REPORT, 2, 1)), "direction"),
    (2, pack(Message(ACK, 0, 2)), "direction"),
    (1, pack(Message(GRANT, 2, 1)), "direction"),
    (0, pack(Message(RESYNC, 0, 0)), "direction"),
    (0, pack(Message(ECHO, 1, 0)), "direction"),
])
def test_receive_drop(socket, beat, reason):
    unit = enabled_socket(socket)
    events = offer(unit, beat)
    assert ("drop", reason) in events
    assert unit.dropped == 1
    assert unit.member_stage is None and unit.coord_stage is None


def test_receive_drop_source_above_count():
    unit = enabled_socket(0, count=2)
    assert ("drop", "src") in offer(unit, pack(Message(REPORT, 2, 0)))
    assert ("drop", "src") in offer(unit, pack(Message(JOIN, 3, 0)))
    assert unit.dropped == 2
    offer(unit, pack(Message(REPORT, 1, 0)))
    assert unit.dropped == 2
    assert unit.coord_stage is not None


def test_receive_pass_and_quiet_cases():
    """A good beat is handed on uncounted, and neither a disabled socket nor a count of one counts."""
    unit = enabled_socket(1)
    events = offer(unit, pack(Message(ECHO, 0, 1)))
    assert not [event for event in events if event[0] == "drop"]
    assert unit.dropped == 0 and unit.member_stage is not None

    unit.write("SBX_CTRL", 0)
    unit.step(SbxInputs())
    for beat in (pack(Message(ECHO, 0, 2)), pack(Message(ECHO, 0, 1)) ^ 1):
        assert not offer(unit, beat)
    assert unit.dropped == 0 and unit.member_stage is None

    for count in (0, 1, 5, 7):
        single = enabled_socket(1, count)
        assert single.count == 1
        outputs = single.step(SbxInputs(rx_valid=True, rx_data=pack(Message(ECHO, 0, 2))))
        assert single.dropped == 0 and not outputs.active
        for _ in range(3 * PERIOD):
            outputs = single.step(SbxInputs())
            assert not outputs.tx_valid


# =============================================================================
# Water-fill
# =============================================================================


def check_level(power, demands, floors, caps):
    level, targets = water_fill(power, demands, floors, caps)
    assert sum(targets) <= power
    if level < (1 << 18) - 1:
        assert sum(sbx.filled(level + 1, demands, floors, caps)) > power
    for target, demand, floor, cap in zip(targets, demands, floors, caps):
        assert floor <= target <= cap
    return level, targets


def test_water_fill_all_fit():
    level, targets = check_level(500 * WATT, watts([50, 60, 70, 80]), watts([5] * 4), watts([500] * 4))
    assert targets == watts([50, 60, 70, 80])
    assert level == (1 << 18) - 1


def test_water_fill_floors_bind():
    _, targets = check_level(350 * WATT, watts([1, 200, 200, 200]), watts([50, 5, 5, 5]), watts([500] * 4))
    assert targets == watts([50, 100, 100, 100])


def test_water_fill_caps_bind():
    _, targets = check_level(700 * WATT, watts([400] * 4), watts([5] * 4), watts([100, 500, 500, 500]))
    assert targets == watts([100, 200, 200, 200])


def test_water_fill_power_below_demands():
    level, targets = check_level(500 * WATT, watts([300] * 4), watts([5] * 4), watts([500] * 4))
    assert level == 125 * WATT and targets == watts([125] * 4)
    level, targets = check_level(501 * WATT, watts([300, 300, 300]), watts([5] * 3), watts([500] * 3))
    assert level == 167 * WATT and sum(targets) == 501 * WATT


def test_water_fill_random():
    generator = random.Random(11)
    for _ in range(300):
        members = generator.randint(2, 4)
        caps = [generator.randint(F_MIN, 0xFFFF) for _ in range(members)]
        floors = [generator.randint(F_MIN, cap) for cap in caps]
        power = generator.randint(sum(floors), sbx.BOARD_MAX)
        demands = [generator.randint(0, 0xFFFF) for _ in range(members)]
        check_level(power, demands, floors, caps)


# =============================================================================
# Registers
# =============================================================================


def test_register_refusals():
    unit = SbxSocket(0, 4)
    assert not unit.write("SBX_PERIOD", 9) and not unit.write("SBX_PERIOD", 21)
    assert not unit.write("SBX_PERIOD", 17)
    assert unit.write("SBX_PERIOD", 16) and unit.period == 16
    assert not unit.write("SBX_LEASE", 17) and not unit.write("SBX_LEASE", 24)
    assert unit.write("SBX_LEASE", 18)
    assert unit.write("SBX_LEASE", 23)
    assert not unit.write("SBX_PERIOD", 21) and unit.write("SBX_PERIOD", 20)
    assert not unit.write("SBX_LEASE", 21) and unit.write("SBX_LEASE", 22)
    assert not unit.write("SBX_RETRY", 2175) and not unit.write("SBX_RETRY", 65536)
    assert unit.write("SBX_RETRY", 2176)

    assert not unit.write("SBX_FLOOR", F_MIN - 1, 1)
    assert not unit.write("SBX_FLOOR", 501 * WATT, 1)
    assert unit.write("SBX_CAP", 200 * WATT, 1)
    assert not unit.write("SBX_FLOOR", 201 * WATT, 1)
    assert unit.write("SBX_FLOOR", 150 * WATT, 1)
    assert not unit.write("SBX_CAP", 149 * WATT, 1)
    assert unit.write("SBX_FLOOR", 150 * WATT, 2)
    assert unit.write("SBX_FLOOR", 150 * WATT, 3)
    assert not unit.write("SBX_FLOOR", 60 * WATT, 0)
    assert unit.write("SBX_FLOOR", 50 * WATT, 0)

    unit.step(SbxInputs())
    assert not unit.write("SBX_BOARD", 499 * WATT)
    assert ("board_refused",) in unit.step(SbxInputs()).events
    assert unit.board == 500 * WATT
    assert unit.write("SBX_BOARD", 1000 * WATT)

    unit.lock()
    assert not unit.write("SBX_CTRL", 1) and not unit.enable
    assert not unit.write("SBX_BOARD", 900 * WATT) and unit.board == 1000 * WATT


# =============================================================================
# Cycle timing
# =============================================================================


def test_member_apply_timing_and_lease():
    """A grant applies in the cycle after it is taken and shows one cycle later; the lease drops it."""
    unit = SbxSocket(1, 2)
    unit.write("SBX_PERIOD", 10)
    unit.write("SBX_LEASE", 12)
    unit.write("SBX_CTRL", 1)
    outputs = unit.step(SbxInputs())
    join_time = 0
    outputs = unit.step(SbxInputs())
    assert outputs.tx_valid and unpack(outputs.tx_data).kind == JOIN
    assert unpack(outputs.tx_data).number == 0

    offer(unit, pack(Message(RESYNC, 0, 1, number=0, epoch=6, lease=12)))
    unit.step(SbxInputs())
    assert unit.resynced and unit.epoch == 6 and unit.lease_live
    assert unit.lease_end == join_time + 4096

    # the first grant of an epoch can only lower the ceiling
    offer(unit, pack(Message(GRANT, 0, 1, number=0, epoch=6, seq=0, grant=300 * WATT, floor=F_MIN, lease=12)))
    unit.step(SbxInputs())
    assert unit.c_in == F_MIN and unit.grants == 1 and unit.next_seq == 1

    take = unit.cycle
    offer(unit, pack(Message(GRANT, 0, 1, number=0, epoch=6, seq=1, grant=300 * WATT, floor=20 * WATT, lease=12)))
    assert take + 1 == unit.cycle
    outputs = unit.step(SbxInputs())
    assert outputs.ceiling == F_MIN
    assert unit.c_in == 300 * WATT and unit.grants == 2
    outputs = unit.step(SbxInputs())
    assert outputs.ceiling == 300 * WATT

    # the ACK waits for the spacing after the JOIN, and the ACK of 1 replaced that of 0
    while not outputs.tx_valid:
        outputs = unit.step(SbxInputs())
    assert unit.cycle - 1 == 2 ** (12 - 4) + 1
    assert unpack(outputs.tx_data).kind == ACK and unpack(outputs.tx_data).seq == 1
    assert unpack(outputs.tx_data).number == 1 and not unpack(outputs.tx_data).lost

    # a repeat is acknowledged again without being applied, others are ignored
    offer(unit, pack(Message(GRANT, 0, 1, number=0, epoch=6, seq=1, grant=400 * WATT, floor=WATT * 20, lease=12)))
    events = unit.step(SbxInputs()).events
    assert [event[0] for event in events] == ["repeat"]
    assert unit.c_in == 300 * WATT and unit.grants == 2 and ACK in unit.pending
    for stale in (Message(GRANT, 0, 1, epoch=5, seq=2, grant=400 * WATT, lease=12),
                  Message(GRANT, 0, 1, epoch=6, seq=3, grant=400 * WATT, lease=12)):
        offer(unit, pack(stale))
        assert not unit.step(SbxInputs()).events
        assert unit.c_in == 300 * WATT

    while unit.t != unit.lease_end:
        assert unit.step(SbxInputs()).ceiling == 300 * WATT
    assert unit.cycle == 4096
    events = unit.step(SbxInputs()).events
    assert ("lease", "member") in events
    outputs = unit.step(SbxInputs())
    assert outputs.ceiling == 20 * WATT
    assert unit.lease_losses == 1 and unit.lost

    # the report of that boundary carries LOST
    assert outputs.tx_valid and unpack(outputs.tx_data).kind == REPORT and unpack(outputs.tx_data).lost

    # a grant at the next number needs a live lease, which only a renewal gives
    offer(unit, pack(Message(GRANT, 0, 1, number=0, epoch=6, seq=2, grant=200 * WATT, floor=WATT * 20, lease=12)))
    unit.step(SbxInputs())
    assert unit.c_in == 20 * WATT and unit.grants == 2


def test_member_message_spacing():
    """Messages leave at least 2^(LEASE-4) cycles apart, one period's worth before the first RESYNC."""
    sim = SbxSystem(count=4, delay=(1, 300), board=500 * WATT, demands=watts([50, 200, 100, 150]))
    sent = {index: [] for index in range(4)}
    sim.channel.filter = lambda src, dst, beat, now: sent[src].append((now, unpack(beat).kind)) and None
    settle(sim)
    sim.demands = watts([150, 100, 50, 200])
    settle(sim)
    sim.run(4 * PERIOD)
    for index in (1, 2, 3):
        times = [cycle for cycle, kind in sent[index]]
        assert len(times) > 10
        gaps = [later - earlier for earlier, later in zip(times, times[1:])]
        assert min(gaps) >= 2 ** (12 - 4)
        assert sent[index][0][1] == JOIN and sent[index][0][0] <= 1
    member = sim.sockets[1]
    assert member.spacing() == 2 ** 8
    member.reset()
    assert member.spacing() == 2 ** (16 - 4)


def test_waiting_join_dropped_by_resync():
    """A JOIN that waits for the spacing is not sent once a RESYNC has started the epoch."""
    unit = SbxSocket(1, 2)
    unit.write("SBX_PERIOD", 10)
    unit.write("SBX_LEASE", 12)
    for _ in range(PERIOD - 20):
        unit.step(SbxInputs())
    unit.write("SBX_CTRL", 1)
    sent = []
    for _ in range(30):
        outputs = unit.step(SbxInputs())
        if outputs.tx_valid:
            sent.append(unpack(outputs.tx_data).kind)
    assert sent == [JOIN] and JOIN in unit.pending
    offer(unit, pack(Message(RESYNC, 0, 1, number=0, epoch=3, lease=12)))
    for _ in range(PERIOD // 2):
        assert not unit.step(SbxInputs()).tx_valid
    assert unit.resynced and not unit.pending


def test_lost_flag_only_expires_an_active_member():
    """LOST from a SYNCING member is ignored, and from an ACTIVE one it expires the member first."""
    unit = enabled_socket(0, count=2)
    for _ in range(D_LINK + 4):
        unit.step(SbxInputs())
    offer(unit, pack(Message(JOIN, 1, 0, number=0, demand=100 * WATT)))
    unit.step(SbxInputs())
    entry = unit.table[1]
    assert entry.state == SYNCING
    epoch = entry.epoch
    offer(unit, pack(Message(REPORT, 1, 0, number=1, epoch=epoch, demand=100 * WATT, lost=1)))
    unit.step(SbxInputs())
    assert entry.state == SYNCING and entry.epoch == epoch and unit.lease_losses == 0

    entry.state = ACTIVE
    entry.a, entry.af, entry.a_valid = 50 * WATT, 10 * WATT, True
    unit.recount(1)
    offer(unit, pack(Message(REPORT, 1, 0, number=2, epoch=epoch, demand=100 * WATT, lost=1)))
    events = unit.step(SbxInputs()).events
    assert ("lease", "coordinator", 1) in events and unit.lease_losses == 1
    assert entry.state == SYNCING and entry.epoch == (epoch + 1) & 0xF


def test_resync_needs_a_live_echo():
    """A RESYNC echoing a report from before the enable is ignored; a taken one sets the lease end."""
    unit = SbxSocket(1, 2)
    unit.write("SBX_PERIOD", 10)
    unit.write("SBX_LEASE", 16)
    unit.write("SBX_CTRL", 1)
    for _ in range(4):
        unit.step(SbxInputs())
    offer(unit, pack(Message(RESYNC, 0, 1, number=0, epoch=2, lease=16)))
    unit.step(SbxInputs())
    assert unit.resynced and unit.lease_end == 1 << 16

    # disable and enable: the old echo no longer counts
    unit.write("SBX_CTRL", 0)
    unit.step(SbxInputs())
    unit.write("SBX_CTRL", 1)
    for _ in range(4):
        unit.step(SbxInputs())
    offer(unit, pack(Message(RESYNC, 0, 1, number=0, epoch=3, lease=16)))
    unit.step(SbxInputs())
    assert not unit.resynced and unit.epoch == 2

    # the JOIN after the enable waits for the spacing; its echo with LEASE 12 sets an earlier end
    while unit.pending:
        unit.step(SbxInputs())
    number = (unit.report_next - 1) & 0xF
    sent = unit.sent_time[number]
    offer(unit, pack(Message(RESYNC, 0, 1, number=number, epoch=3, lease=12)))
    unit.step(SbxInputs())
    assert unit.resynced and unit.epoch == 3 and unit.lease_end == sent + (1 << 12)


def test_new_epoch_in_wrapping_order():
    unit = enabled_socket(0, count=2)
    for _ in range(D_LINK + 4):
        unit.step(SbxInputs())
    entry = unit.table[1]
    number = 0
    for joined, expect in ((14, 15), (2, 3), (12, 4)):
        offer(unit, pack(Message(JOIN, 1, 0, number=number, epoch=joined)))
        unit.step(SbxInputs())
        assert entry.epoch == expect
        # a message of the new epoch ends the RESYNC, so the next JOIN starts another epoch
        offer(unit, pack(Message(REPORT, 1, 0, number=number + 1, epoch=entry.epoch)))
        unit.step(SbxInputs())
        number += 2


def test_coordinator_grant_timing():
    """Grant beats leave w+1 after the visits that follow an 18 x N + 2 cycle water-fill."""
    for count in (2, 4):
        sim = SbxSystem(count=count, delay=(1, 50), board=500 * WATT, demands=watts([100] * count))
        settle(sim)
        sim.demands = watts([80 + 3 * member for member in range(count)])
        # the reports of the next boundary carry the demands to the pass after it
        boundary = (sim.now // PERIOD + 2) * PERIOD
        sim.run(boundary + PERIOD - sim.now)
        formed = [(cycle, event[1]) for cycle, _, event in events_of(sim, "grant_formed", 0, boundary)
                  if cycle < boundary + PERIOD]
        assert formed == [(boundary + 18 * count + 2 + member + 1, member) for member in range(count)]


def test_visit_stalls_behind_a_message_of_its_member():
    """A message of member 1 in cycle m+1 at its visit delays the grant beat by one cycle."""
    sim = SbxSystem(count=2, delay=(1, 20), board=500 * WATT, demands=watts([100, 100]))
    settle(sim)
    sim.demands = watts([100, 120])
    boundary = (sim.now // PERIOD + 2) * PERIOD
    sim.run(boundary - sim.now + 30)
    member = sim.sockets[1]
    report = pack(Message(REPORT, 1, 0, number=(member.report_next - 1) & 0xF, epoch=member.epoch,
                          seq=member.last_applied, average=sim.averages[1] >> 16, demand=120 * WATT))
    visit = boundary + 18 * 2 + 2 + 1
    sim.channel.inject(1, report, visit - 1)
    sim.run(boundary + PERIOD - sim.now)
    formed = [cycle for cycle, _, event in events_of(sim, "grant_formed", 0, boundary) if event[1] == 1]
    assert formed[0] == visit + 2
    assert sim.sockets[1].c_in == 120 * WATT


def test_echo_once_per_period():
    """A settled member is sent exactly one ECHO in every period and nothing else."""
    sim = SbxSystem(count=4, delay=(1, 50), demands=watts([100] * 4))
    settle(sim)
    sim.run(PERIOD - sim.now % PERIOD)
    sent = []
    sim.channel.filter = lambda src, dst, beat, now: sent.append((now // PERIOD, dst, unpack(beat).kind))
    sim.run(6 * PERIOD)
    from_coordinator = [item for item in sent if item[2] in KINDS_FROM_COORDINATOR]
    assert sorted(from_coordinator) == sorted((period, member, ECHO) for period in range(sim.now // PERIOD - 6,
                                                                                           sim.now // PERIOD)
                                              for member in (1, 2, 3))


# =============================================================================
# Board simulations
# =============================================================================


def test_startup_settles_to_targets():
    for count in (2, 4):
        sim = SbxSystem(count=count, board=400 * WATT, demands=watts([50, 200, 100, 150][:count]))
        settle(sim)
        coordinator = sim.sockets[0]
        assert [sock.c_in for sock in sim.sockets] == coordinator.targets[:count]
        assert sum(coordinator.targets[:count]) <= 400 * WATT
        sim.run(8 * PERIOD)
        assert sim.invariant_checks == sim.now
        assert [sock.lease_losses for sock in sim.sockets] == [0] * count


def busy_and_idle(delay: tuple[int, int]) -> tuple[int, SbxSystem]:
    sim = SbxSystem(count=4, delay=delay, board=500 * WATT, smoothing=6, demands=watts([100, 100, 200, 100]))
    settle(sim)
    sim.run(PERIOD - sim.now % PERIOD + 1)
    change = sim.now
    sim.demands = watts([100, 290, 10, 100])
    sim.run(8 * PERIOD, until=lambda system: system.sockets[1].c_in == 290 * WATT)
    assert sim.sockets[1].c_in == 290 * WATT
    applied = [cycle for cycle, _ in sim.history[1] if cycle >= change]
    return applied[-1] - change, sim


def test_busy_takes_idle_budget():
    latency, sim = busy_and_idle((1, 200))
    assert sim.sockets[2].c_in == 10 * WATT
    assert latency <= BOUND


@pytest.mark.xfail(strict=True, reason="with E = 10 an ACK can return after the next visit, so a raise that "
                                       "waits for a donor's ACK takes three periods plus the link, which the "
                                       "progress bound of invariant 5 no longer covers")
def test_busy_takes_idle_budget_at_link_bound():
    latency, _ = busy_and_idle((1000, 1008))
    assert latency <= BOUND


def test_progress_bound_at_link_bound():
    """With E = 12 and delays at the link bound, decreases and raises from free budget meet the bound."""
    period = 1 << 12
    bound = 2 * period + 2 * D_LINK
    sim = SbxSystem(count=4, period=12, lease=14, delay=(1000, 1008), board=600 * WATT,
                    demands=watts([100, 100, 200, 100]))
    settle(sim, 40 * period)
    sim.run(period - sim.now % period + 1)
    change = sim.now
    sim.demands = watts([100, 150, 10, 100])
    sim.run(bound)
    donor = [cycle for cycle, grant in sim.history[2] if cycle >= change]
    receiver = [cycle for cycle, grant in sim.history[1] if cycle >= change]
    assert donor and donor[0] - change <= bound and sim.sockets[2].c_in == 10 * WATT
    assert receiver and receiver[0] - change <= bound and sim.sockets[1].c_in == 150 * WATT


def test_donor_average_falls_slowly():
    """The receiver is raised only as the donor's average falls, so the averages keep within P_board."""
    sim = SbxSystem(count=4, delay=(1, 300), board=500 * WATT, smoothing=12, demands=watts([100, 100, 200, 100]))
    sim.check_averages = True
    settle(sim)
    sim.run(30 * PERIOD)
    assert sim.averages_over == 0
    change = sim.now
    sim.demands = watts([100, 290, 10, 100])
    donor_cut = None
    raised = None
    while raised is None and sim.now < change + 100 * PERIOD:
        sim.step()
        if donor_cut is None and sim.sockets[2].c_in == 10 * WATT:
            donor_cut = sim.now
        if sim.sockets[1].c_in == 290 * WATT:
            raised = sim.now
            donor_average = sim.sockets[0].table[2].average
    assert donor_cut is not None and raised is not None
    assert raised - donor_cut > 4 * PERIOD
    assert donor_average + 390 * WATT <= 500 * WATT
    assert sim.averages_over == 0
    assert sim.history[1][-1][1] == 290 * WATT


def test_lowered_board_waits_for_sk():
    sim = SbxSystem(count=4, delay=(1, 200), board=800 * WATT, smoothing=8, demands=watts([200] * 4))
    settle(sim)
    coordinator = sim.sockets[0]
    assert coordinator.p_in == 800 * WATT
    assert coordinator.write("SBX_BOARD", 500 * WATT)
    waited = 0
    while coordinator.p_in == 800 * WATT and waited < 40 * PERIOD:
        sim.step()
        waited += 1
        if coordinator.p_in == 800 * WATT:
            assert coordinator.sk > 500 * WATT or coordinator.update_busy
    assert coordinator.p_in == 500 * WATT and coordinator.sk <= 500 * WATT
    assert waited > PERIOD
    settle(sim)
    assert [sock.c_in for sock in sim.sockets] == watts([125] * 4)

    # a higher value is in force at once
    assert coordinator.write("SBX_BOARD", 900 * WATT)
    sim.step()
    assert coordinator.p_in == 900 * WATT


def test_reset_hold_blocks_raises():
    """With one member absent after the coordinator's reset, only decreases are sent until H."""
    sim = SbxSystem(count=4, delay=(1, 100), board=2000 * WATT, demands=watts([100, 100, 100, 300]),
                    starts=[0, 0, 0, 10 ** 9])
    sim.run(20 * PERIOD)
    coordinator = sim.sockets[0]
    assert [entry.state for entry in coordinator.table[:3]] == [ACTIVE] * 3
    assert coordinator.table[3].state == sbx.ABSENT
    sim.demands = watts([300, 300, 300, 300])
    sim.run(10 * PERIOD)
    for member in range(3):
        values = [unpack(event[2]).grant for _, _, event in events_of(sim, "grant_formed", 0) if event[1] == member]
        assert values and max(values) == values[0] < 300 * WATT
        assert coordinator.targets[member] == 300 * WATT
    assert coordinator.sk - coordinator.table[0].k + 300 * WATT <= coordinator.p_in

    short = SbxSystem(count=4, delay=(1, 100), board=2000 * WATT, demands=watts([100, 100, 100, 300]),
                      starts=[0, 0, 0, 10 ** 9], hold=12 * PERIOD)
    short.run(14 * PERIOD)
    short.demands = watts([300, 300, 300, 300])
    short.run(10 * PERIOD)
    assert all(entry.a == 300 * WATT for entry in short.sockets[0].table[:3])
    assert [sock.c_in for sock in short.sockets[:3]] == watts([300] * 3)


# =============================================================================
# Loss, repetition and one-way links
# =============================================================================


KINDS_FROM_MEMBER = (JOIN, REPORT, ACK)
KINDS_FROM_COORDINATOR = (RESYNC, GRANT, ECHO)


def first_of_kind(kind: int, verdict: str, after: int = 0):
    state = {"done": False}

    def rule(src, dst, beat, now):
        if not state["done"] and now >= after and src in (0, 1) and dst in (0, 1) and unpack(beat).kind == kind:
            state["done"] = True
            state["cycle"] = now
            return verdict
        return None
    return rule, state


@pytest.mark.parametrize("verdict", ["drop", "repeat"])
@pytest.mark.parametrize("kind", KINDS_FROM_MEMBER + KINDS_FROM_COORDINATOR)
def test_message_lost_or_repeated(kind, verdict):
    sim = SbxSystem(count=2, delay=(1, 300), board=500 * WATT, demands=watts([100, 150]))
    after = {JOIN: 1000, RESYNC: 0}.get(kind, 12 * PERIOD)
    rule, state = first_of_kind(kind, verdict, after)
    sim.channel.filter = rule
    settle(sim)
    target = 150 * WATT
    if kind not in (JOIN, RESYNC):
        sim.run(max(0, after - sim.now))
        sim.demands = watts([100, 250])
        target = 250 * WATT
    settle(sim)
    sim.run(6 * PERIOD)
    assert state["done"]
    assert sim.settled() and sim.sockets[1].c_in == target
    assert sim.sockets[1].lease_losses == 0
    if kind in (GRANT, ACK) and verdict == "drop":
        assert sim.sockets[0].retries >= 1
    if kind == ACK and verdict == "drop":
        assert events_of(sim, "repeat", 1)
    if kind == GRANT and verdict == "repeat":
        assert events_of(sim, "repeat", 1)
    assert sim.sockets[1].grants == sim.applies[1]
    assert sim.invariant_checks == sim.now


@pytest.mark.parametrize("verdict", ["drop", "repeat"])
def test_leave_lost_or_repeated(verdict):
    sim = SbxSystem(count=2, delay=(1, 300), board=500 * WATT, demands=watts([100, 150]))
    settle(sim)
    rule, state = first_of_kind(LEAVE, verdict)
    sim.channel.filter = rule
    sim.sockets[1].write("SBX_CTRL", 0)
    sim.run(2 * D_LINK)
    assert state["done"] and sim.sockets[1].c_in == F_MIN
    entry = sim.sockets[0].table[1]
    if verdict == "repeat":
        assert entry.state == EXPIRED and entry.k == F_MIN
        assert sim.sockets[0].lease_losses == 0
    else:
        assert entry.state == ACTIVE
        sim.run(5000)
        assert entry.state == EXPIRED and sim.sockets[0].lease_losses == 1
    sim.sockets[1].write("SBX_CTRL", 1)
    settle(sim)
    assert sim.sockets[1].c_in == 150 * WATT


def test_member_to_coordinator_loss():
    """Reports lost: the member's lease runs out first, then the coordinator's, then a new epoch."""
    sim = SbxSystem(count=2, delay=(1, 300), board=500 * WATT, demands=watts([100, 300]))
    settle(sim)
    sim.sockets[1].write("SBX_FLOOR", 20 * WATT, 1)
    sim.sockets[0].write("SBX_FLOOR", 20 * WATT, 1)
    sim.demands = watts([100, 280])
    settle(sim)
    epoch = sim.sockets[0].table[1].epoch
    start = sim.now
    sim.channel.up[(1, 0)] = False
    sim.run(4 * 4096)
    member = events_of(sim, "lease", 1, start)
    coordinator = [item for item in events_of(sim, "lease", 0, start) if item[2][1] == "coordinator"]
    assert len(member) == 1 and len(coordinator) == 1
    assert coordinator[0][0] > member[0][0] + sbx.APPLY_TIME
    assert sim.sockets[1].c_in == 20 * WATT
    entry = sim.sockets[0].table[1]
    assert entry.state == EXPIRED and entry.k == 20 * WATT

    sim.channel.up[(1, 0)] = True
    settle(sim)
    assert sim.sockets[0].table[1].epoch != epoch
    assert sim.sockets[1].c_in == 280 * WATT


def test_coordinator_to_member_loss():
    sim = SbxSystem(count=2, delay=(1, 300), board=500 * WATT, demands=watts([100, 300]))
    settle(sim)
    start = sim.now
    sim.channel.up[(0, 1)] = False
    sim.run(4 * 4096)
    assert len(events_of(sim, "lease", 1, start)) == 1
    assert sim.sockets[1].c_in == F_MIN
    sim.channel.up[(0, 1)] = True
    sim.run(20 * PERIOD)
    assert sim.sockets[1].c_in == 300 * WATT


def test_coordinator_to_member_loss_is_safe():
    """The member falls to its floor first, and its next report, with LOST, expires it at the coordinator."""
    sim = SbxSystem(count=2, delay=(1, 300), board=500 * WATT, demands=watts([100, 300]))
    settle(sim)
    start = sim.now
    sim.channel.up[(0, 1)] = False
    sim.run(4 * 4096)
    member = events_of(sim, "lease", 1, start)
    coordinator = [item for item in events_of(sim, "lease", 0, start) if item[2][1] == "coordinator"]
    assert len(member) == 1 and coordinator
    assert coordinator[0][0] > member[0][0]
    assert sim.sockets[1].c_in == F_MIN
    assert sim.sockets[0].table[1].state in (SYNCING, EXPIRED) and sim.sockets[0].table[1].k >= F_MIN


# =============================================================================
# Resets and disable
# =============================================================================


def test_stale_grant_and_ack_across_member_reset():
    sim = SbxSystem(count=2, delay=(1, 300), board=500 * WATT, demands=watts([100, 300]))
    settle(sim)
    grant = [event[2] for _, _, event in events_of(sim, "grant_formed", 0) if event[1] == 1][-1]
    epoch = sim.sockets[0].table[1].epoch
    ack = pack(Message(ACK, 1, 0, number=sim.sockets[1].report_next, epoch=epoch, seq=unpack(grant).seq,
                       average=0, demand=300 * WATT))

    sim.demands = watts([100, 200])
    sim.run(PERIOD - sim.now % PERIOD + 100)
    sim.reset(1)
    sim.channel.inject(0, grant, sim.now + 2)
    sim.run(10)
    assert sim.sockets[1].c_in == F_MIN and sim.sockets[1].grants == 0

    # the member rejoins; the old ACK then reaches the coordinator of the new epoch
    sim.run(2 * PERIOD, until=lambda system: system.sockets[0].table[1].epoch != epoch)
    entry = sim.sockets[0].table[1]
    assert entry.epoch != epoch
    sim.channel.inject(1, ack, sim.now + 1)
    sim.run(4)
    assert entry.state == SYNCING and not entry.a_valid
    sim.channel.inject(0, grant, sim.now + 1)
    sim.run(4)
    assert sim.sockets[1].grants == 0
    settle(sim)
    assert sim.sockets[1].c_in == 200 * WATT


def test_stale_grant_and_ack_across_coordinator_reset():
    sim = SbxSystem(count=4, delay=(1, 300), board=500 * WATT, demands=watts([100, 150, 100, 100]))
    settle(sim)
    grant = [event[2] for _, _, event in events_of(sim, "grant_formed", 0) if event[1] == 1][-1]
    message = unpack(grant)
    ack = pack(Message(ACK, 1, 0, number=sim.sockets[1].report_next, epoch=message.epoch, seq=message.seq,
                       demand=150 * WATT))
    sim.reset(0)
    reset_at = sim.now
    assert sim.sockets[0].sk == 4 * K_MAX

    # an ACK during the drain and one after it change nothing
    sim.channel.inject(1, ack, sim.now + 10)
    sim.run(50)
    assert sim.sockets[0].table[1].state == sbx.ABSENT
    sim.run(D_LINK + 10 - (sim.now - reset_at))
    sim.channel.inject(1, ack, sim.now)
    sim.run(5)
    entry = sim.sockets[0].table[1]
    assert not entry.a_valid

    # the member is moved to a new epoch, after which the old grant is ignored
    sim.run(3 * PERIOD, until=lambda system: system.sockets[1].epoch != message.epoch)
    assert sim.sockets[1].epoch == (message.epoch + 1) & 0xF
    grants = sim.sockets[1].grants
    sim.channel.inject(0, grant, sim.now + 1)
    sim.run(4)
    assert sim.sockets[1].grants == grants
    settle(sim)
    assert [sock.c_in for sock in sim.sockets] == watts([100, 150, 100, 100])


def setup_member_state(state: str) -> SbxSystem:
    sim = SbxSystem(count=2, delay=(1, 300), board=500 * WATT, demands=watts([100, 300]))
    member = sim.sockets[1]
    if state == "joined":
        sim.channel.filter = lambda src, dst, beat, now: "drop" if dst == 1 else None
        sim.run(3 * PERIOD)
        assert member.joined and not member.resynced
    elif state == "resynced":
        sim.channel.filter = lambda src, dst, beat, now: "drop" if unpack(beat).kind == GRANT else None
        sim.run(4 * PERIOD)
        assert member.resynced and member.grants == 0
    elif state == "granted":
        settle(sim)
        assert member.lease_live and member.c_in == 300 * WATT
    elif state == "lease lost":
        settle(sim)
        sim.channel.up[(0, 1)] = False
        sim.run(5000)
        assert not member.lease_live and member.lease_losses == 1
    sim.channel.filter = None
    sim.channel.up[(0, 1)] = True
    return sim


@pytest.mark.parametrize("state", ["joined", "resynced", "granted", "lease lost"])
def test_disable_in_every_member_state(state):
    sim = setup_member_state(state)
    member = sim.sockets[1]
    f_app = member.f_app
    dropped = member.dropped
    member.write("SBX_CTRL", 0)
    sim.step()
    assert member.c_in == f_app and not member.resynced and not member.lease_live
    assert LEAVE in member.pending or member.queue.get((0, LEAVE)) is not None \
        or unpack(member.tx_beat).kind == LEAVE
    sim.channel.inject(0, pack(Message(ECHO, 0, 1, epoch=member.epoch, lease=12)), sim.now + 1)
    sim.channel.inject(0, pack(Message(ECHO, 0, 1, epoch=member.epoch, lease=12)) ^ 1, sim.now + 2)
    sim.run(2 * D_LINK)
    assert member.c_in == f_app and member.dropped == dropped and not member.lease_live
    entry = sim.sockets[0].table[1]
    assert entry.state == EXPIRED
    assert entry.k == (f_app if entry.a_valid else K_MAX)
    member.write("SBX_CTRL", 1)
    settle(sim)
    assert member.c_in == 300 * WATT


def test_disable_before_join_sends_nothing():
    unit = SbxSocket(1, 2)
    unit.write("SBX_CTRL", 1)
    unit.write("SBX_CTRL", 0)
    for _ in range(2 * PERIOD):
        assert not unit.step(SbxInputs()).tx_valid
    assert unit.c_in == F_MIN and not unit.joined


def test_coordinator_disable_lets_leases_run_out():
    sim = SbxSystem(count=4, delay=(1, 300), board=500 * WATT, demands=watts([100, 150, 100, 100]))
    settle(sim)
    sim.sockets[0].write("SBX_CTRL", 0)
    sim.run(2 * 4096 + 2 * D_LINK)
    assert all(sock.c_in == F_MIN for sock in sim.sockets)
    assert [sock.lease_losses for sock in sim.sockets[1:]] == [1, 1, 1]
    sim.sockets[0].write("SBX_CTRL", 1)
    settle(sim)
    assert [sock.c_in for sock in sim.sockets] == watts([100, 150, 100, 100])


# =============================================================================
# Random soak
# =============================================================================


def soak(seed: int, count: int, periods: int, disable: bool = False) -> SbxSystem:
    generator = random.Random(seed)
    sim = SbxSystem(count=count, seed=seed, board=(150 * count) * WATT, drop=0.02, corrupt=0.01,
                    stall=0.2, smoothing=9, demands=watts([100] * count))
    for period in range(periods):
        if period % 3 == 0:
            sim.demands = [generator.randint(5, 300) * WATT for _ in range(count)]
        if disable and period % 7 == 3:
            member = sim.sockets[generator.randrange(1, count)]
            member.write("SBX_CTRL", 0 if member.enable else 1)
        sim.run(PERIOD)
    return sim


@pytest.mark.parametrize("seed, count", [(1, 4), (2, 4), (3, 2), (4, 2)])
def test_random_soak(seed, count):
    sim = soak(seed, count, 120)
    assert sim.invariant_checks == sim.now
    assert sim.channel.lost > 0 and sim.channel.corrupted > 0
    assert sum(sock.dropped for sock in sim.sockets) >= sim.channel.corrupted // 2
    assert sum(sim.applies) > 20


@pytest.mark.parametrize("seed, count", [
    (5, 4),
    (6, 2),
])
def test_random_soak_with_disable(seed, count):
    """Members leave and rejoin on top of loss, corruption and delay."""
    sim = soak(seed, count, 120, disable=True)
    assert sim.invariant_checks == sim.now
    assert sum(sim.generation) > 2 * count
    assert sum(sim.applies) > 20


# =============================================================================
# Rule cases of the exchange
# =============================================================================


def first_grant_case(sim: SbxSystem) -> None:
    settle(sim)
    sim.channel.up[(2, 0)] = False
    sim.channel.up[(0, 2)] = False
    sim.run(8000)
    assert sim.states()[2] == "expired"

    # the rejoining report misses the visits of its own pass, so the next pass sends both grants
    sim.run(PERIOD - sim.now % PERIOD + 10)
    sim.demands = watts([50, 10, 440])
    sim.channel.pair_delay[(2, 0)] = (100, 100)
    sim.channel.pair_delay[(0, 1)] = (1000, 1008)
    sim.channel.up[(2, 0)] = True
    sim.channel.up[(0, 2)] = True
    sim.run(10 * PERIOD)


def test_first_grant_of_an_epoch_only_lowers():
    """The unchecked first grant of a rejoining member no longer raises it past P_in."""
    sim = SbxSystem(count=3, delay=(1, 100), board=500 * WATT, demands=watts([50, 400, 5]))
    sim.sk_bound = False
    first_grant_case(sim)
    assert sim.invariant_checks == sim.now


def test_first_grant_of_an_epoch_is_checked():
    """The first grant of an epoch carries F_min, so the grants stay within P_in with every member ACTIVE."""
    sim = SbxSystem(count=3, delay=(1, 100), board=500 * WATT, demands=watts([50, 400, 5]))
    first_grant_case(sim)


def test_first_grant_keeps_the_floor():
    """A member that rejoins is brought to F_min by its first grant, then to its target and floor."""
    sim = SbxSystem(count=2, delay=(1, 100), board=500 * WATT, floors=watts([5, 20]), demands=watts([100, 300]))
    settle(sim)
    sim.reset(1)
    sim.run(6 * PERIOD)
    applied = [unpack(event[1]) for _, index, event in sim.log if index == 1 and event[0] == "apply"]
    assert applied[-2].seq == 0 and applied[-2].grant == applied[-2].floor == F_MIN
    assert sim.settled() and sim.sockets[1].f_app == 20 * WATT


def test_lease_raise_keeps_timer_ahead():
    """A larger SBX_LEASE lengthens the coordinator's running lease, so it never expires a member early."""
    sim = SbxSystem(count=2, delay=(1, 100), board=500 * WATT, demands=watts([50, 400]))
    settle(sim)
    sim.channel.up[(1, 0)] = False
    for sock in sim.sockets:
        assert sock.write("SBX_LEASE", 16)
    sim.run(1400)
    assert sim.sockets[1].lease_left() > 4096 + 2 * PERIOD
    sim.channel.up[(0, 1)] = False
    sim.demands = watts([450, 400])
    sim.run(30000)


def test_report_number_wrap_within_lease():
    """With the message spacing no echo of an old report number can match a newer report."""
    sim = SbxSystem(count=2, delay=(1, 100), board=500 * WATT, lease=16, demands=watts([50, 400]))
    settle(sim)
    sim.channel.up[(1, 0)] = False
    sim.demands = watts([450, 400])
    sim.run(80 * PERIOD)


def test_shortest_lease_holds_without_loss():
    """A lease of 2^(E+2) outlasts a report's round trip, so no lease runs out without loss."""
    sim = SbxSystem(count=4, lease=12, delay=(100, 300), board=400 * WATT, demands=watts([50, 200, 100, 150]))
    sim.run(30 * PERIOD)
    assert [sock.lease_losses for sock in sim.sockets] == [0] * 4
