# =============================================================================
# sbx_scenarios.py : exchange bench scenarios shared by RTL and model runs
# =============================================================================

from __future__ import annotations

import random

from sbx_bench import WATT, Board, BenchError, Settings
from pmc_model import sbx
from pmc_model.sbx import (ABSENT, ACK, ACTIVE, D_LINK, ECHO, EXPIRED, F_MIN, GRANT, JOIN, LEAVE, REPORT,
                           RESYNC, SYNCING, Message, pack, unpack)

PERIOD = 1 << 10
LEASE  = 1 << 12


def watts(values: list[int]) -> list[int]:
    return [value * WATT for value in values]


def check(condition: bool, text: str) -> None:
    if not condition:
        raise BenchError(text)


def first_of_kind(kind: int, verdict: str, after: int, pair: tuple[int, int] = (0, 1)):
    """A link filter that drops or repeats the first beat of one kind between a pair after a cycle."""
    state = {"done": False}

    def rule(src, dst, beat, now):
        if not state["done"] and now >= after and {src, dst} == set(pair) and unpack(beat).kind == kind:
            state["done"] = True
            state["cycle"] = now
            return verdict
        return None
    return rule, state


# =============================================================================
# Normal operation
# =============================================================================


async def joins_and_first_grants(board: Board) -> None:
    board.set_all(board=400 * WATT)
    board.demands = watts([50, 200, 100, 150])
    await board.settle()
    check(board.ceilings() == board.targets(), f"ceilings {board.ceilings()}, targets {board.targets()}")
    await board.run(4 * PERIOD)
    check(board.settled(), "left the targets without a change")
    check(all(model.lease_losses == 0 for model in board.models), "lease lost without loss")
    for index in range(4):
        check(board.trackers[index].applies >= 2, f"socket {index} applied {board.trackers[index].applies}")
        check(board.events("resync", index), f"socket {index} took no RESYNC")


async def busy_takes_idle_budget(board: Board) -> None:
    board.demands = watts([100, 100, 200, 100])
    board.smoothing = 6
    await board.settle()
    await board.run(PERIOD - board.now % PERIOD + 1)
    change = board.now
    board.demands = watts([100, 290, 10, 100])
    await board.run(10 * PERIOD, until=lambda item: item.observed[1].ceiling == 290 * WATT)
    check(board.observed[1].ceiling == 290 * WATT, f"busy socket at {board.observed[1].ceiling}")
    check(board.observed[2].ceiling == 10 * WATT, f"idle socket at {board.observed[2].ceiling}")
    check(board.now - change < 10 * PERIOD, "raise took too long")
    await board.settle()


async def donor_average_falls_slowly(board: Board) -> None:
    board.demands = watts([100, 100, 200, 100])
    board.smoothing = 11
    await board.settle()
    await board.run(12 * PERIOD)
    board.check_averages = True
    change = board.now
    board.demands = watts([100, 290, 10, 100])
    donor_cut = raised = None
    while raised is None and board.now < change + 60 * PERIOD:
        await board.run(1)
        if donor_cut is None and board.observed[2].ceiling == 10 * WATT:
            donor_cut = board.now
        if board.observed[1].ceiling == 290 * WATT:
            raised = board.now
    check(donor_cut is not None and raised is not None, f"donor cut {donor_cut}, raise {raised}")
    check(raised - donor_cut > 4 * PERIOD, f"raised {raised - donor_cut} cycles after the donor's cut")
    check(board.averages_over == 0, f"averages above P_board in {board.averages_over} cycles")


async def quiet_then_grant(board: Board) -> None:
    """A grant after a long quiet spell is still applied and acknowledged."""
    board.demands = watts([100, 100, 100, 100])
    await board.settle()
    for quiet, demand in ((20, 80), (40, 60)):
        await board.run(quiet * PERIOD)
        board.demands = watts([100, demand, 100, 100])
        await board.settle()


async def board_lowered_and_raised(board: Board) -> None:
    board.set_all(board=800 * WATT)
    board.demands = watts([200] * 4)
    board.smoothing = 8
    await board.settle()
    coordinator = board.observed[0].status
    check(coordinator["board_in_force"] == 800 * WATT, "P_in not 800 W")
    board.set_all(board=500 * WATT)
    waited = 0
    while board.observed[0].status["board_in_force"] == 800 * WATT and waited < 40 * PERIOD:
        await board.run(1)
        waited += 1
    check(board.observed[0].status["board_in_force"] == 500 * WATT, "lower P_board never in force")
    check(waited > PERIOD, f"lower P_board in force after {waited} cycles")
    await board.settle()
    check(board.ceilings() == watts([125] * 4), f"ceilings {board.ceilings()}")
    board.set_all(board=900 * WATT)
    await board.run(4)
    check(board.observed[0].status["board_in_force"] == 900 * WATT, "higher P_board not in force at once")
    await board.settle()
    check(board.ceilings() == watts([200] * 4), f"ceilings {board.ceilings()}")


# =============================================================================
# Loss and repetition
# =============================================================================


def lost_and_repeated(kind: int):
    async def scenario(board: Board) -> None:
        board.demands = watts([100, 150, 100, 100])
        for verdict in ("drop", "repeat"):
            # the coordinator ignores the link while it drains after its reset
            after = max(board.now, 1000 if kind in (JOIN, RESYNC) else 0)
            if kind in (JOIN, RESYNC):
                # a fresh join of socket 1 carries the first JOIN and RESYNC of its epoch
                board.reset(1, 4)
            rule, state = first_of_kind(kind, verdict, after)
            board.channel.filter = rule
            if kind == LEAVE:
                await board.settle()
                board.enable(1, False)
                await board.run(2 * D_LINK + LEASE)
                check(board.observed[1].ceiling == F_MIN, "disabled member not at its floor")
                board.enable(1, True)
            elif kind not in (JOIN, RESYNC):
                await board.settle()
                board.demands = watts([100, 250 if board.demands[1] == 150 * WATT else 150, 100, 100])
            await board.settle()
            await board.run(6 * PERIOD)
            check(state["done"], f"no {sbx.TYPE_NAMES[kind]} to {verdict}")
            check(board.settled(), f"not settled after the {verdict}")
            if kind in (GRANT, ACK) and verdict == "drop":
                check(board.models[0].retries >= 1, "no retransmission")
            if kind == ACK and verdict == "drop" or kind == GRANT and verdict == "repeat":
                check(board.events("repeat", 1), "no repeated grant acknowledged")
            board.channel.filter = None
    scenario.__name__ = f"lost_and_repeated_{sbx.TYPE_NAMES[kind]}"
    return scenario


async def one_way_loss(board: Board) -> None:
    board.demands = watts([100, 300, 50, 50])
    await board.settle()

    # reports lost: the member's lease runs out first, then the coordinator's
    start = board.now
    epoch = board.models[0].table[1].epoch
    board.channel.up[(1, 0)] = False
    await board.run(4 * LEASE)
    member = board.events("lease", 1, start)
    coordinator = [item for item in board.events("lease", 0, start) if item[2][1] == "coordinator"]
    check(len(member) == 1 and len(coordinator) == 1, f"lease events {member} {coordinator}")
    check(coordinator[0][0] > member[0][0] + sbx.APPLY_TIME, "coordinator expired the member first")
    check(board.observed[1].ceiling == F_MIN, "member not at its floor")
    board.channel.up[(1, 0)] = True
    await board.settle()
    check(board.models[0].table[1].epoch != epoch, "no new epoch")

    # grants and echoes lost: the member's next message carries LOST
    start = board.now
    board.channel.up[(0, 1)] = False
    await board.run(2 * LEASE)
    check(len(board.events("lease", 1, start)) == 1, "member lease did not run out")
    check(board.observed[1].ceiling == F_MIN, "member not at its floor")
    check(board.models[0].table[1].state in (SYNCING, EXPIRED), "coordinator still counts the old grant")
    board.channel.up[(0, 1)] = True
    await board.settle()


async def lease_raised(board: Board) -> None:
    """A larger SBX_LEASE while reports are lost lengthens the coordinator's lease with the member's."""
    board.demands = watts([50, 400, 0, 0])
    await board.settle()
    board.channel.up[(1, 0)] = False
    board.set_all(lease=16)
    await board.run(1400)
    check(board.models[1].lease_left() > LEASE + 2 * PERIOD, "member lease not lengthened")
    board.channel.up[(0, 1)] = False
    board.demands = watts([450, 400, 0, 0])
    await board.run(80000, until=lambda item: item.observed[1].ceiling == F_MIN)
    check(board.observed[1].ceiling == F_MIN, "member not at its floor")
    await board.run(2 * PERIOD)
    check(board.models[0].table[1].state == EXPIRED, "coordinator did not expire the member")
    board.channel.up[(1, 0)] = True
    board.channel.up[(0, 1)] = True
    await board.settle(60 * PERIOD)


async def long_lease_spacing(board: Board) -> None:
    """With LEASE 16 a member's messages are 4,096 cycles apart, so ACKs and REPORTs wait together."""
    board.set_all(lease=16)
    board.demands = watts([100, 100, 0, 0])
    await board.settle(80 * PERIOD)
    for demand in (150, 120, 200):
        await board.run(PERIOD // 2 + 3 * PERIOD)
        board.demands = watts([100, demand, 0, 0])
        await board.settle(80 * PERIOD)


async def lease_expiry(board: Board) -> None:
    board.set_all(floors=watts([5, 5, 20, 5]))
    board.demands = watts([100, 100, 200, 100])
    await board.settle()
    start = board.now
    board.channel.up[(2, 0)] = False
    board.channel.up[(0, 2)] = False
    await board.run(2 * LEASE + 2 * PERIOD)
    check(board.observed[2].ceiling == 20 * WATT, f"expired member at {board.observed[2].ceiling}")
    entry = board.models[0].table[2]
    check(entry.state == EXPIRED and entry.k == 20 * WATT, "coordinator does not count the floor")
    check(board.observed[2].status["lease_losses"] == 1, "member lease loss not counted")
    check(board.observed[0].status["lease_losses"] >= 1, "coordinator lease loss not counted")
    check(board.events("lease", 2, start), "no lease event")
    board.channel.up[(2, 0)] = True
    board.channel.up[(0, 2)] = True
    await board.settle()


# =============================================================================
# Resets and disable
# =============================================================================


async def stale_across_member_reset(board: Board) -> None:
    board.demands = watts([100, 300, 50, 50])
    await board.settle()
    grant = [beat for _, index, beat in board.sent if index == 0 and unpack(beat).kind == GRANT
             and unpack(beat).dst == 1][-1]
    epoch = board.models[0].table[1].epoch
    ack = pack(Message(ACK, 1, 0, number=board.models[1].report_next, epoch=epoch, seq=unpack(grant).seq,
                       demand=300 * WATT))
    board.demands = watts([100, 200, 50, 50])
    await board.run(PERIOD - board.now % PERIOD + 100)
    board.reset(1, 6)
    await board.run(6)
    board.inject(0, 1, grant, board.now + 2)
    await board.run(10)
    check(board.observed[1].ceiling == F_MIN and board.observed[1].status["grants"] == 0, "stale grant applied")
    await board.run(3 * PERIOD, until=lambda item: item.models[0].table[1].epoch != epoch)
    check(board.models[0].table[1].epoch != epoch, "no new epoch")
    board.inject(1, 0, ack, board.now + 1)
    await board.run(4)
    check(board.models[0].table[1].state == SYNCING, "stale ACK taken")
    board.inject(0, 1, grant, board.now + 1)
    await board.run(4)
    await board.settle()
    check(board.observed[1].ceiling == 200 * WATT, "member not back at its target")


async def stale_across_coordinator_reset(board: Board) -> None:
    board.demands = watts([100, 150, 100, 100])
    await board.settle()
    grant = [beat for _, index, beat in board.sent if index == 0 and unpack(beat).kind == GRANT
             and unpack(beat).dst == 1][-1]
    message = unpack(grant)
    ack = pack(Message(ACK, 1, 0, number=board.models[1].report_next, epoch=message.epoch, seq=message.seq,
                       demand=150 * WATT))
    board.reset(0, 6)
    await board.run(6)
    reset_at = board.now
    board.inject(1, 0, ack, board.now + 10)
    await board.run(50)
    check(board.models[0].table[1].state == ABSENT, "ACK taken during the drain")
    await board.run(D_LINK + 10 - (board.now - reset_at))
    board.inject(1, 0, ack, board.now)
    await board.run(5)
    check(not board.models[0].table[1].a_valid, "stale ACK taken after the drain")
    await board.run(3 * PERIOD, until=lambda item: item.models[1].epoch != message.epoch)
    check(board.models[1].epoch == (message.epoch + 1) & 0xF, "member not moved to a new epoch")
    grants = board.observed[1].status["grants"]
    board.inject(0, 1, grant, board.now + 1)
    await board.run(4)
    check(board.observed[1].status["grants"] == grants, "stale grant applied")
    await board.settle()


async def beats_held_in_reset(board: Board) -> None:
    """Beats due while the member is in reset wait on the link and are taken from its cycle 0."""
    board.demands = watts([100, 150, 0, 0])
    await board.settle()

    # only the two beats below travel to the member
    board.channel.up[(0, 1)] = False
    await board.run(D_LINK, until=lambda item: not item.channel.pairs[(0, 1)] and item.waiting[1] is None)
    check(not board.channel.pairs[(0, 1)], "link to the member not drained")
    first = pack(Message(GRANT, 0, 1, epoch=1)) ^ (1 << 60)
    second = pack(Message(ECHO, 0, 1, epoch=1)) ^ (1 << 7)
    board.reset(1, 6)
    board.inject(0, 1, first, board.now + 1)
    board.inject(0, 1, second, board.now + 1)
    await board.run(6)
    check(board.waiting[1] == first, "no beat offered at the end of the reset")

    # the second is counted whether or not ENABLE is already in force in cycle 0
    cycle0 = board.now
    await board.run(4)
    taken = [cycle for cycle, beat in board.delivered[1] if beat in (first, second)]
    check(taken == [cycle0, cycle0 + 1], f"held beats taken in cycles {taken}, cycle 0 is {cycle0}")
    check(board.observed[1].status["dropped"] >= 1, "held beat not counted")
    board.channel.up[(0, 1)] = True
    await board.settle()


async def disable_member_states(board: Board) -> None:
    board.demands = watts([100, 300, 50, 50])
    member = board.models[1]

    async def disable_and_back(label: str) -> None:
        f_app = board.observed[1].status["floor"]
        board.enable(1, False)
        await board.run(3)
        check(board.observed[1].ceiling == f_app, f"{label}: ceiling not at F_app after disable")
        echo = pack(Message(ECHO, 0, 1, epoch=member.epoch, lease=12))
        board.inject(0, 1, echo, board.now + 1)
        board.inject(0, 1, echo ^ 1, board.now + 2)
        dropped = board.observed[1].status["dropped"]
        await board.run(2 * D_LINK)
        check(board.observed[1].status["dropped"] == dropped, f"{label}: disabled socket counted a drop")
        check(board.observed[1].ceiling == f_app, f"{label}: ceiling moved while disabled")
        check(not member.lease_live and not member.resynced, f"{label}: member still live")
        check(board.models[0].table[1].state == EXPIRED, f"{label}: member not expired at the coordinator")
        board.channel.filter = None
        board.channel.up[(0, 1)] = True
        board.enable(1, True)
        await board.settle()

    # granted
    await board.settle()
    await disable_and_back("granted")

    # lease lost
    board.channel.up[(0, 1)] = False
    await board.run(LEASE + PERIOD, until=lambda item: not member.lease_live)
    check(not member.lease_live, "lease did not run out")
    await disable_and_back("lease lost")

    # joined, with every beat to the member lost
    board.enable(1, False)
    await board.run(PERIOD)
    board.channel.filter = lambda src, dst, beat, now: "drop" if dst == 1 else None
    board.enable(1, True)
    await board.run(3 * PERIOD)
    check(member.joined and not member.resynced, "member not in the joined state")
    await disable_and_back("joined")

    # resynced, with every grant lost
    board.enable(1, False)
    await board.run(PERIOD)
    board.channel.filter = lambda src, dst, beat, now: "drop" if unpack(beat).kind == GRANT else None
    board.enable(1, True)
    await board.run(4 * PERIOD, until=lambda item: member.resynced)
    check(member.resynced, "member not resynced")
    await disable_and_back("resynced")


async def disable_coordinator(board: Board) -> None:
    board.demands = watts([100, 150, 100, 100])
    await board.settle()
    start = board.now
    board.enable(0, False)
    await board.run(2 * LEASE + 2 * D_LINK)
    check(board.ceilings()[1:] == [F_MIN] * 3, f"ceilings {board.ceilings()}")
    check(all(board.events("lease", index, start) for index in (1, 2, 3)), "leases did not run out")
    check(not any(board.sent[position][1] == 0 and board.sent[position][0] > start + 4
                  for position in range(len(board.sent))), "disabled coordinator sent a beat")
    board.enable(0, True)
    await board.settle()


# =============================================================================
# Receive checks and the count strap
# =============================================================================


async def receive_checks(board: Board) -> None:
    """Count 3, so source 3 is out of range; socket 3 is held in reset."""
    board.demands = watts([100, 150, 100, 0])
    await board.settle()

    def with_crc(body: int) -> int:
        return sbx.crc8(body) << 56 | body

    cases = [
        (0, 1, pack(Message(GRANT, 0, 1, epoch=1)) ^ (1 << 60), "crc"),
        (0, 1, pack(Message(ECHO, 0, 1, epoch=1)) ^ (1 << 7), "crc"),
        (1, 0, pack(Message(REPORT, 1, 0)) ^ (1 << 30), "crc"),
        (0, 1, pack(Message(ECHO, 0, 2)), "dst"),
        (1, 0, pack(Message(REPORT, 1, 2)), "dst"),
        (0, 1, with_crc(0 << 53 | 0 << 51 | 1 << 49), "type"),
        (2, 0, with_crc(0 << 53 | 2 << 51 | 0 << 49), "type"),
        (3, 0, pack(Message(REPORT, 3, 0)), "src"),
        (3, 1, pack(Message(ECHO, 3, 1)), "src"),
        (2, 1, pack(Message(REPORT, 2, 1)), "direction"),
        (1, 0, pack(Message(ECHO, 1, 0)), "direction"),
        (2, 1, pack(Message(GRANT, 2, 1)), "direction"),
    ]
    for src, dst, beat, reason in cases:
        before = board.observed[dst].status["dropped"]
        events = len(board.events("drop", dst))
        board.inject(src, dst, beat, board.now + 1)
        await board.run(6)
        check(board.observed[dst].status["dropped"] == before + 1, f"{reason} beat to {dst} not counted once")
        dropped = board.events("drop", dst)[events:]
        check([event[2][1] for event in dropped] == [reason], f"{reason}: model drops {dropped}")
    await board.settle()

    # the count clear
    for item in board.settings:
        item.clear = 1
    await board.run(4)
    check(all(board.observed[index].status["dropped"] == 0 for index in range(3)), "drop counts not cleared")


async def count_one(board: Board) -> None:
    """Every socket strapped to a count of one, or to 0 or 5 taken as one: idle, silent, deaf, uncounted."""
    board.demands = watts([100, 150, 100, 100])
    for _ in range(4):
        for index in range(4):
            board.inject((index + 1) % 4, index, pack(Message(ECHO, 0, index)), board.now + 3)
        board.inject(1, 0, pack(Message(REPORT, 1, 0)), board.now + 5)
        await board.run(3 * PERIOD)
    for index in range(4):
        status = board.observed[index].status
        check(not board.observed[index].active and status["dropped"] == 0, f"socket {index} counted a beat")
        check(status["grants"] == 0, f"socket {index} applied a grant")
    check(not board.sent, f"{len(board.sent)} beats sent")


# =============================================================================
# Random soak
# =============================================================================


async def random_soak(board: Board, seed: int, periods: int) -> None:
    generator = random.Random(seed)
    board.smoothing = 9
    # changes fall mid-period, away from the reports of the boundaries
    await board.run(PERIOD // 2)
    for period in range(periods):
        if period % 3 == 0:
            board.demands = [generator.randint(5, 300) * WATT for _ in range(4)]
        if period % 7 == 3:
            index = generator.randrange(1, board.count)
            board.enable(index, not board.settings[index].enable)
        if period % 11 == 5:
            board.reset(generator.randrange(1, board.count), 5)
        await board.run(PERIOD)
    check(board.channel.lost > 0 and board.channel.corrupted > 0, "no loss or corruption")
    check(sum(tracker.applies for tracker in board.trackers) > 20, "few grants applied")


# =============================================================================
# Index
# =============================================================================


SETUPS = {
    "joins_and_first_grants": (dict(), joins_and_first_grants),
    "busy_takes_idle_budget": (dict(delay=(1, 200)), busy_takes_idle_budget),
    "donor_average_falls_slowly": (dict(), donor_average_falls_slowly),
    "board_lowered_and_raised": (dict(delay=(1, 200)), board_lowered_and_raised),
    "quiet_then_grant": (dict(count=2), quiet_then_grant),
    "one_way_loss": (dict(count=2), one_way_loss),
    "lease_expiry": (dict(count=3), lease_expiry),
    "lease_raised": (dict(count=2), lease_raised),
    "long_lease_spacing": (dict(count=2), long_lease_spacing),
    "stale_across_member_reset": (dict(count=2), stale_across_member_reset),
    "stale_across_coordinator_reset": (dict(), stale_across_coordinator_reset),
    "beats_held_in_reset": (dict(count=2), beats_held_in_reset),
    "disable_member_states": (dict(count=2), disable_member_states),
    "disable_coordinator": (dict(), disable_coordinator),
    "receive_checks": (dict(count=3), receive_checks),
    "count_one": (dict(count=1, running=[0, 1, 2, 3]), count_one),
    "count_zero": (dict(count=0, running=[0, 1, 2, 3]), count_one),
    "count_five": (dict(count=5, running=[0, 1, 2, 3]), count_one),
    "random_soak_1": (dict(seed=1, drop=0.02, corrupt=0.01, stall=0.2),
                      lambda board: random_soak(board, 1, 50)),
    "random_soak_2": (dict(seed=2, count=3, drop=0.03, corrupt=0.02, stall=0.1),
                      lambda board: random_soak(board, 2, 50)),
}
for _kind in (JOIN, REPORT, ACK, LEAVE, RESYNC, GRANT, ECHO):
    _scenario = lost_and_repeated(_kind)
    SETUPS[_scenario.__name__] = (dict(count=2), _scenario)


def make_board(name: str, dut) -> tuple[Board, object]:
    options, scenario = SETUPS[name]
    options = dict(options)
    return Board(dut, **options), scenario
