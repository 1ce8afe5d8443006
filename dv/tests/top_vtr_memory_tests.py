# =============================================================================
# top_vtr_memory_tests.py : trim memory tests on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import RegulatorConfig, TopEnv, as_int  # noqa: E402
from env.coverage import hit  # noqa: E402
from env.margin import EMERGENCY_CODE, MarginSettings  # noqa: E402
from pmc_model import apb_timing, vtr  # noqa: E402
from pmc_model.droop import CLUSTERS, MONITORS_PER_CLUSTER  # noqa: E402
from top_reg_tests import raw_apb  # noqa: E402
from top_vtr_cases_tests import PortLog  # noqa: E402
from top_vtr_tests import (ENTRY, INTERVAL, LIMIT, MOVE_CYCLES, SLOWER_ENTRY, TABLES, VtrBench,  # noqa: E402
                           bring_up, enable_trim, finish, prepare, read, write)

LOG = logging.getLogger("cocotb.top_vtr")
LOG.setLevel(logging.INFO)

MASK32 = 0xFFFF_FFFF

# ---- Entries, settings and bounds --------------------------------------------------

FAST           = ENTRY
SLOW           = SLOWER_ENTRY
VID_FAST       = TABLES[0][FAST].vid
VID_SLOW       = TABLES[0][SLOW].vid
DIVIDER_FAST   = TABLES[0][FAST].divider
WINDOW         = 1
BACKOFF        = 2
HOLDOFF        = 2
DOMAINS        = regmap.NUM_DOMAINS

WARNING_FORCED   = 80
EMERGENCY_FORCED = 40
COLD_C           = -40.0
HOT_C            = 100.0

# An acknowledge settles the domain, the step is issued in that cycle and the
# request is queued from the next one. Eight cycles leave room for the
# channel register without allowing a wait for a window end.
STEP_GAP       = 8
REST_WINDOWS   = 60
TRIM_STEPS     = 32
BUSY_CYCLES    = 300


def memory_field(status: int) -> int:
    return (status >> vtr.MEMORY_LSB) & 0x1F


def trim_field(status: int) -> int:
    return (status >> regmap.PMC_VTR_TRIM_LSB) & 0x1F


# =============================================================================
# Port log on the trimming bench
# =============================================================================


class PortView:
    """The fields that the port log of the review cases reads of its bench.

    The known flags and limits follow the trimming bench's samples, which lag
    the ports by a few cycles, so the voltage safety rule is checked from a
    few cycles after a point becomes known.
    """

    def __init__(self, env: TopEnv, bench: VtrBench) -> None:
        self.env = env
        self.dut = env.dut
        self.bench = bench
        self.rows = {domain: TABLES[domain % CLUSTERS] for domain in range(DOMAINS)}
        self.known = [False] * DOMAINS
        self.limits = [0] * DOMAINS
        self.task = cocotb.start_soon(self._follow())

    async def _follow(self) -> None:
        while True:
            await FallingEdge(self.dut.clk_i)
            sample = self.bench.last_sample
            if sample is None or self.env.clock_reset.in_reset:
                self.known = [False] * DOMAINS
                continue
            for c in range(CLUSTERS):
                self.known[c] = self.bench.committed[c] and sample.known[c]
                self.limits[c] = self.bench.trim.settings[c].limit


async def memory_bench(dut, clusters: list[int], settings: MarginSettings | None = None,
                       regulator: RegulatorConfig | None = None, entry: int = FAST):
    env, bench = await bring_up(dut, settings, regulator=regulator)
    log = PortLog(PortView(env, bench))
    await prepare(env, bench, clusters, entry)
    return env, bench, log


# =============================================================================
# Helpers
# =============================================================================


async def wait_until(env: TopEnv, predicate, limit: int, text: str) -> int:
    start = env.cycle
    while env.cycle - start < limit:
        if predicate():
            return env.cycle
        await env.cycles(4)
        env.watchdog.kick()
    raise AssertionError(f"{text} not seen within {limit} cycles")


def settled_at(bench: VtrBench, c: int, entry: int, trim: int | None = None) -> bool:
    sample = bench.last_sample
    if sample is None:
        return False
    seq = sample.seq[c]
    return seq.settled and sample.goal[c] == entry and (trim is None or seq.trim == trim)


async def move(env: TopEnv, c: int, entry: int) -> int:
    return await write(env, f"SEQ_REQUEST[{c}]", entry)


async def converge(env: TopEnv, bench: VtrBench, c: int, entry: int, label: str, problems: list[str],
                   temperature: float | None = None) -> int:
    """Window loop at rest on the entry: three window ends in a row keep t. Returns t."""
    predicted = bench.margin.predicted_trim(c, entry, LIMIT, temperature=temperature)
    await wait_until(env, lambda: settled_at(bench, c, entry), 8 * INTERVAL, f"{label}: settled at entry {entry}")
    since = env.cycle

    def rested() -> bool:
        ends = [reason for cycle, reason in bench.window_reasons[c] if cycle >= since]
        return len(ends) >= 3 and all(reason in ("window_end", "at_limit", "untrimmed") for reason in ends[-3:]) \
            and settled_at(bench, c, entry)

    await wait_until(env, rested, REST_WINDOWS * (WINDOW * INTERVAL + MOVE_CYCLES), f"{label}: rest at entry {entry}")
    await bench.settle()
    trim = bench.trim_now(c)
    LOG.info("%s: cluster %d rests at entry %d with t %d, margin model %d", label, c, entry, trim, predicted)
    if abs(trim - predicted) > 1:
        problems.append(f"{label}: cluster {c} rests at t {trim} at entry {entry}, the margin model predicts "
                        f"{predicted}")
    return trim


async def read_status(env: TopEnv, bench: VtrBench, c: int) -> tuple[int, int]:
    """TRIM and MEMORY of VTR_STATUS; the bench checks the word against the model."""
    status = await read(env, f"VTR_STATUS[{c}]")
    await bench.settle()
    return trim_field(status), memory_field(status)


def decisions_since(bench: VtrBench, c: int, since: int, reason: str | None = None,
                    command: int | None = None) -> list[tuple[int, int, str]]:
    return [d for d in bench.decisions[c] if d[0] >= since and (reason is None or d[2] == reason)
            and (command is None or d[1] == command)]


def forgets_since(bench: VtrBench, c: int, since: int) -> list[tuple[int, str, int]]:
    return [action for action in bench.memory_actions[c] if action[0] >= since
            and action[1] in ("forgot", "commit", "commit_done")]


def check_steps(requests, reference: int | None, label: str, problems: list[str]) -> None:
    """Climb requests one VID step apart, each raised within STEP_GAP cycles of the acknowledge before it.

    reference is the last acknowledge ahead of the first climb request, of the
    rail or the divider.
    """
    if requests and (reference is None or not 0 < requests[0].raised - reference <= STEP_GAP):
        problems.append(f"{label}: first climb request {requests[0].vid} raised in cycle {requests[0].raised}, the "
                        f"last acknowledge before it in cycle {reference}")
    for before, after in zip(requests, requests[1:]):
        if after.vid != before.vid - 1:
            problems.append(f"{label}: request {after.vid} follows {before.vid}, not one step below it")
        if before.acked is None or after.raised <= before.acked:
            problems.append(f"{label}: request {after.vid} raised in cycle {after.raised} before the acknowledge of "
                            f"{before.vid} (cycle {before.acked})")
        elif after.raised - before.acked > STEP_GAP:
            problems.append(f"{label}: request {after.vid} raised {after.raised - before.acked} cycles after the "
                            f"acknowledge of {before.vid}, more than {STEP_GAP}")


async def arrive(env: TopEnv, bench: VtrBench, log: PortLog, c: int, entry: int, remembered: int, label: str,
                 problems: list[str], counted_from: list[int] | None = None) -> dict:
    """Move to the entry and wait for the domain to settle at its remembered trim; returns the figures.

    The climb must be made of memory steps alone, one per acknowledged rail
    request, with no window end involved. VTR_LOWERED must grow by the
    TrimLower decisions between its two reads, or count from the cycle in
    counted_from[0] when a VTR_CLEAR completed in that cycle.
    """
    old = bench.last_sample.goal[c]
    first = await env.apb.read(regmap.PMC_VTR_LOWERED(c))
    since = await move(env, c, entry)
    faster = entry > old
    arrived = await wait_until(env, lambda: settled_at(bench, c, entry, remembered),
                               2 * INTERVAL + (TRIM_STEPS + 2) * MOVE_CYCLES, f"{label}: arrival at t {remembered}")
    await bench.settle()

    # the goal changes in the cycle before the new entry shows, and the loop may move t at the old entry until then
    changed = next(cycle for cycle, goal, _ in bench.memories[c] if cycle > since and goal == entry) - 1
    trim_before = next(trim for cycle, trim in reversed(bench.trims[c]) if cycle <= changed)
    start = 0 if faster else vtr.slower_entry_trim(trim_before, TABLES[c][old].vid, TABLES[c][entry].vid)
    steps = max(0, remembered - start)
    landed = next((cycle for cycle, trim in reversed(bench.trims[c]) if cycle > changed and trim == remembered),
                  changed)
    status_trim, memory = await read_status(env, bench, c)
    last = await env.apb.read(regmap.PMC_VTR_LOWERED(c))
    await bench.settle()
    requests = [r for r in log.rail_requests(c, changed) if r.raised <= arrived]
    dividers = log.divider_requests(c, changed)
    divider_acks = [cycle for cycle, domain, _ in log.div_acks if domain == c and cycle >= changed]
    lowers = [d for d in decisions_since(bench, c, changed, command=vtr.LOWER) if d[0] < landed]
    memory_steps = [d for d in lowers if d[2] == "memory_step"]
    counted_since = counted_from[0] if counted_from else first.sample
    base = 0 if counted_from else first.rdata
    counted = [d for d in decisions_since(bench, c, counted_since, command=vtr.LOWER) if d[0] < last.sample]
    vid = TABLES[c][entry].vid
    level = TABLES[c][old].vid - trim_before
    LOG.info("%s: entry %d to %d, t %d to %d, requests %s, dividers %s, %d memory steps, %d cycles", label, old,
             entry, trim_before, remembered, [(r.vid, r.raised, r.acked) for r in requests], dividers,
             len(memory_steps), landed - since)

    if memory != status_trim or abs(status_trim - remembered) > 1:
        problems.append(f"{label}: VTR_STATUS TRIM {status_trim} MEMORY {memory} after the arrival at t "
                        f"{remembered}")
    if len(memory_steps) != steps or len(lowers) != steps:
        problems.append(f"{label}: {len(memory_steps)} memory steps and {len(lowers)} TrimLower decisions, "
                        f"expected {steps} memory steps only")
    if (last.rdata - base) & MASK32 != len(counted) or (not counted_from and len(counted) < steps):
        problems.append(f"{label}: VTR_LOWERED {first.rdata} to {last.rdata} over {len(counted)} TrimLower "
                        f"decisions since cycle {counted_since}, {steps} memory steps in the climb")
    if memory_steps:
        trims = [trim for cycle, trim in bench.trims[c] if memory_steps[0][0] < cycle <= landed]
        if trims != list(range(start + 1, remembered + 1)):
            problems.append(f"{label}: t went {trims}, expected one step at a time from {start} to {remembered}")
    climb = [vid - trim for trim in range(start + 1, remembered + 1)]

    if faster:
        # untrimmed raise, the divider after its acknowledge, then the climb
        expected = [vid] + climb
        if [r.vid for r in requests] != expected:
            problems.append(f"{label}: rail requests {[r.vid for r in requests]}, expected {expected}")
        if [value for _, value in dividers] != [TABLES[c][entry].divider]:
            problems.append(f"{label}: divider requests {dividers}, expected [{TABLES[c][entry].divider}]")
        elif requests:
            if requests[0].acked is None or requests[0].acked >= dividers[0][0]:
                problems.append(f"{label}: divider raised in cycle {dividers[0][0]}, the rail acknowledged at the "
                                f"untrimmed VID {vid} in cycle {requests[0].acked}")
            if len(requests) > 1 and requests[1].raised <= dividers[0][0]:
                problems.append(f"{label}: first climb request in cycle {requests[1].raised} ahead of the divider "
                                f"raise in cycle {dividers[0][0]}")
        acks = [cycle for cycle in divider_acks + [requests[0].acked if requests else None]
                if cycle is not None and (len(requests) < 2 or cycle < requests[1].raised)]
        check_steps(requests[1:], max(acks, default=None), label, problems)
        if len(requests) > 1 and landed - requests[1].raised > steps * MOVE_CYCLES:
            problems.append(f"{label}: climb of {steps} steps took {landed - requests[1].raised} cycles")
    else:
        # the divider goes down first, the rail never rises, and the climb goes one step at a time
        moved = [vid - start] if vid - start != level else []
        expected = moved + climb
        if [r.vid for r in requests] != expected:
            problems.append(f"{label}: rail requests {[r.vid for r in requests]}, expected {expected}")
        risen = [r.vid for r in requests if r.vid > level]
        if risen:
            problems.append(f"{label}: the slower move raised the rail from {level} to {risen}")
        if [value for _, value in dividers] != [TABLES[c][entry].divider]:
            problems.append(f"{label}: divider requests {dividers}, expected [{TABLES[c][entry].divider}]")
        elif requests and requests[0].raised <= dividers[0][0]:
            problems.append(f"{label}: rail request in cycle {requests[0].raised} ahead of the divider decrease in "
                            f"cycle {dividers[0][0]}")
        climbing = requests[len(moved):]
        acks = [cycle for cycle in divider_acks + [r.acked for r in requests[:len(moved)]]
                if cycle is not None and (not climbing or cycle < climbing[0].raised)]
        check_steps(climbing, max(acks, default=None), label, problems)
    return {"since": changed, "landed": landed, "steps": steps, "start": start, "requests": requests}


# =============================================================================
# Faster and slower moves
# =============================================================================


@cocotb.test()
async def vtr_memory_faster_move(dut):
    """A move back to a faster entry lands at its remembered trim.

    Cluster 2 converges at entry 20, moves to entry 16 and converges there.
    The move back to entry 20 raises the rail to the untrimmed VID, and the
    divider follows its acknowledge. The domain then climbs back to the trim
    it had at entry 20 by memory steps, one VID step per acknowledged request,
    and VTR_LOWERED counts every step. VTR_STATUS.MEMORY reads each entry's
    memory while the domain rests there.
    """
    c = 2
    env, bench, log = await memory_bench(dut, [c])
    await enable_trim(env, [c], window=WINDOW)
    problems: list[str] = []
    trim_fast = await converge(env, bench, c, FAST, "entry 20", problems)
    _, memory = await read_status(env, bench, c)
    if memory != trim_fast:
        problems.append(f"MEMORY {memory} at rest on entry {FAST}, expected t {trim_fast}")

    await move(env, c, SLOW)
    trim_slow = await converge(env, bench, c, SLOW, "entry 16", problems)
    _, memory = await read_status(env, bench, c)
    if memory != trim_slow:
        problems.append(f"MEMORY {memory} at rest on entry {SLOW}, expected t {trim_slow}")

    figures = await arrive(env, bench, log, c, FAST, trim_fast, "back to entry 20", problems)
    if figures["steps"] < 4:
        problems.append(f"only {figures['steps']} steps to climb, the case needs a deeper memory")
    if not problems:
        hit("top.vtr.memory", "faster_climb")
        hit("top.vtr.memory", "status_readback")
        hit("top.vtr.memory", "lowered_counts_steps")
    await finish(env, bench, problems)


@cocotb.test()
async def vtr_memory_slower_move(dut):
    """A move to a slower entry with a deeper memory descends one step per acknowledged request.

    Cluster 3 converges at entry 16, moves up to entry 20 and converges there
    by windows (its memory is still 0). Back at entry 16 the carried trim is
    below the memory of entry 16, so the domain climbs to it by memory steps:
    the rail never rises, the divider goes down before any rail request, and
    no request covers more than one step.
    """
    c = 3
    env, bench, log = await memory_bench(dut, [c], entry=SLOW)
    await enable_trim(env, [c], window=WINDOW)
    problems: list[str] = []
    trim_slow = await converge(env, bench, c, SLOW, "entry 16", problems)
    since = await move(env, c, FAST)
    trim_fast = await converge(env, bench, c, FAST, "entry 20", problems)
    if decisions_since(bench, c, since, reason="memory_step"):
        problems.append("memory steps at entry 20, whose memory was 0")
    carried = vtr.slower_entry_trim(trim_fast, VID_FAST, VID_SLOW)
    if trim_slow - carried < 4:
        problems.append(f"memory {trim_slow} of entry {SLOW} is not well above the carried trim {carried}")
    await arrive(env, bench, log, c, SLOW, trim_slow, "down to entry 16", problems)
    if not problems:
        hit("top.vtr.memory", "slower_climb")
    await finish(env, bench, problems)


@cocotb.test()
async def vtr_memory_up_down_up(dut):
    """Up, down and up again lands at the remembered trim each time (design review R29).

    Cluster 4 rests at entry 16, moves up to entry 20 and converges there,
    then goes down, up, down and up again. Every arrival must land at the trim
    that the entry had when the domain left it, by memory steps alone, so the
    untrimmed raise of a move up never overwrites the memory of the entry
    left behind. A VTR_CLEAR in the middle of one climb restarts the lowered
    count, which the bench compares with the model, and leaves the memory.
    """
    c = 4
    env, bench, log = await memory_bench(dut, [c], entry=SLOW)
    await enable_trim(env, [c], window=WINDOW)
    problems: list[str] = []
    remembered = {SLOW: await converge(env, bench, c, SLOW, "entry 16", problems)}
    await move(env, c, FAST)
    remembered[FAST] = await converge(env, bench, c, FAST, "entry 20", problems)

    landings = []
    for turn, entry in enumerate((SLOW, FAST, SLOW, FAST)):
        label = f"turn {turn + 1} to entry {entry}"
        cleared: list[int] = []
        if turn == 1:
            clearing = cocotb.start_soon(clear_in_climb(env, bench, log, c, cleared))
        figures = await arrive(env, bench, log, c, entry, remembered[entry], label, problems,
                               counted_from=cleared if turn == 1 else None)
        landings.append((entry, remembered[entry], figures["steps"]))
        if turn == 1:
            await clearing
            climb = [d[0] for d in decisions_since(bench, c, figures["since"], reason="memory_step")]
            if not cleared or not climb or not climb[0] < cleared[0] < climb[-1]:
                problems.append(f"VTR_CLEAR completed in cycle {cleared[:1]}, not inside the climb "
                                f"{climb[:1]} to {climb[-1:]}")
        await env.cycles(2 * INTERVAL)
        trim, memory = await read_status(env, bench, c)
        if memory != trim:
            problems.append(f"{label}: MEMORY {memory} with t {trim} at rest")
        remembered[entry] = trim
    LOG.info("up, down and up: landings (entry, remembered trim, memory steps) %s", landings)
    if any(steps < 2 for _, _, steps in landings):
        problems.append(f"a landing with fewer than two memory steps: {landings}")
    if not problems:
        hit("top.vtr.memory", "up_down_up")
        hit("top.vtr.memory", "clear_in_climb")
    await finish(env, bench, problems)


async def clear_in_climb(env: TopEnv, bench: VtrBench, log: PortLog, c: int, cleared: list[int]) -> None:
    """VTR_CLEAR of the cluster once the third climb request is on the rail; its completion cycle goes in cleared."""
    start = env.cycle
    for _ in range(8 * INTERVAL):
        await FallingEdge(env.dut.clk_i)
        requests = [r for r in log.rail_requests(c, start) if r.accepted is not None]
        if len(requests) >= 3:
            done = await env.apb.write(regmap.PMC_VTR_CLEAR, 1 << c)
            if not done.error:
                cleared.append(done.cycle)
            LOG.info("VTR_CLEAR in the climb completed in cycle %d", done.cycle)
            return


# =============================================================================
# Design review R30: a stale memory on a hot cluster with a busy channel
# =============================================================================


@cocotb.test()
async def vtr_memory_stale_hot_busy_channel(dut):
    """A stale deep memory on a cluster that has since become hot backs off without any emergency.

    Cluster 0 converges at -40 degC at entry 16, whose memory then holds a
    trim that would take the hot rail below the emergency threshold, moves up
    to entry 20 and is heated slowly to 100 degC there, the loop raising t
    without a warning. Back at entry 16 the memory steps walk the rail down
    one step per acknowledge until the first warning, while clusters 1 and 2
    keep moving between entries. From that warning the regulator holds ready
    low and withholds the acknowledges of rails 1 and 2 for 300 cycles, so
    the back-off raise waits behind a busy channel. No emergency may occur,
    the rail may not fall below its level at the warning, and the memory is
    cleared by the back-off.
    """
    c = 0
    others = [1, 2]
    settings = MarginSettings(temperature=[COLD_C] * CLUSTERS)
    env, bench, log = await memory_bench(dut, [c] + others, settings, entry=SLOW)
    await enable_trim(env, [c], window=WINDOW)
    problems: list[str] = []
    stale = await converge(env, bench, c, SLOW, "cold at entry 16", problems, temperature=COLD_C)
    await move(env, c, FAST)
    await converge(env, bench, c, FAST, "cold at entry 20", problems, temperature=COLD_C)

    # heat by one VID step of margin every three windows
    heating = env.cycle
    since = heating
    ramp = int((HOT_C - COLD_C) / 8.0 * 3 * (WINDOW * INTERVAL + MOVE_CYCLES))

    def heat(t: int, margin) -> None:
        progress = min(1.0, max(0.0, (t - heating) / ramp))
        margin.settings.temperature[c] = COLD_C + (HOT_C - COLD_C) * progress

    bench.temperature_hook = heat
    await env.cycles(ramp)
    hot_fast = await converge(env, bench, c, FAST, "hot at entry 20", problems, temperature=HOT_C)
    if decisions_since(bench, c, since, command=vtr.BACKOFF) or bench.warning_cycles[c]:
        problems.append(f"the heating gave back-offs or warnings ({bench.warning_cycles[c]} warning cycles), so "
                        f"the stale memory is gone")
    if bench.memory.memory(c, SLOW) != stale:
        problems.append(f"memory of entry {SLOW} is {bench.memory.memory(c, SLOW)} after the heating, expected the "
                        f"stale {stale}")
    carried = vtr.slower_entry_trim(hot_fast, VID_FAST, VID_SLOW)
    if bench.margin.settled_minimum(c, SLOW, stale, temperature=HOT_C) >= EMERGENCY_CODE:
        problems.append(f"the stale memory {stale} is not deep enough to reach the emergency code when hot")

    # traffic on rails 1 and 2, then the move down
    stop = [False]
    traffic = cocotb.start_soon(move_others(env, others, stop))
    busy = cocotb.start_soon(hold_channel(env, bench, c, others))
    emergencies = list(bench.emergency_cycles)
    since = await move(env, c, SLOW)
    held_at = await busy
    await wait_until(env, lambda: settled_at(bench, c, SLOW), 8 * INTERVAL, "settled after the back-off")
    await env.cycles(2 * INTERVAL)
    stop[0] = True
    await traffic
    await bench.settle()

    requests = log.rail_requests(c, since)
    backoffs = decisions_since(bench, c, since, command=vtr.BACKOFF)
    steps = decisions_since(bench, c, since, reason="memory_step")
    edge = next((cycle for cycle, _, reason in backoffs if reason == "warning_edge"), None)
    trims = [trim for cycle, trim in bench.trims[c] if cycle >= since]
    deepest = max(trims, default=0)
    lowest = VID_SLOW - deepest
    handshakes = [(r.vid, r.raised, r.accepted, r.acked) for r in requests][:24]
    figure = (f"stale memory {stale} at entry {SLOW}, hot rest {hot_fast} at entry {FAST}, carried {carried}, "
              f"{len(steps)} memory steps, deepest t {deepest} (VID {lowest}), warning edge {edge}, busy from "
              f"{held_at}, back-offs {backoffs[:4]}, requests {handshakes}")
    LOG.info("stale hot memory: %s", figure)
    if edge is None:
        problems.append(f"no warning edge on the way down: {figure}")
    else:
        raise_request = next((r for r in requests if r.raised > edge and r.vid > lowest), None)
        if raise_request is None or raise_request.accepted is None:
            problems.append(f"no back-off raise accepted after the warning edge in cycle {edge}")
        elif raise_request.accepted - edge < BUSY_CYCLES // 2:
            problems.append(f"back-off raise accepted {raise_request.accepted - edge} cycles after the warning "
                            f"edge, the channel was not busy")
        below = [r.vid for r in requests if r.raised > edge and r.vid < lowest]
        if below:
            problems.append(f"rail requests {below} below the level {lowest} of the warning")
        forgot = [action for action in forgets_since(bench, c, edge) if action[0] == edge]
        if not forgot:
            problems.append(f"the back-off in cycle {edge} did not clear the memory "
                            f"({bench.memory_actions[c][-4:]})")
        if any(d[0] > edge for d in steps):
            problems.append(f"memory steps after the back-off: {[d for d in steps if d[0] > edge][:4]}")
    if bench.emergency_cycles != emergencies:
        problems.append(f"emergency cycles {emergencies} to {bench.emergency_cycles}")
    if bench.margin.settled_minimum(c, SLOW, deepest, temperature=HOT_C) <= EMERGENCY_CODE:
        problems.append(f"deepest t {deepest} reaches the emergency code by the margin model")
    if len(steps) < 2 or deepest >= stale:
        problems.append(f"the climb went from {carried} to {deepest}, the stale memory was {stale}")
    if not problems:
        hit("top.vtr.memory", "stale_hot_busy")
        hit("top.vtr.memory", "forget_backoff")
    await finish(env, bench, problems)


async def move_others(env: TopEnv, others: list[int], stop: list[bool]) -> None:
    """The other clusters move between entries 20 and 4, one move per interval."""
    entry = 4
    while not stop[0]:
        for other in others:
            await move(env, other, entry)
        entry = FAST if entry == 4 else 4
        await env.cycles(INTERVAL)
        env.watchdog.kick()


async def hold_channel(env: TopEnv, bench: VtrBench, c: int, others: list[int]) -> int | None:
    """From the first TrimBackoff of the cluster on cmd_o, ready low and the other rails unanswered for a while."""
    probe = bench.probe.handles["cmd_o"]
    code = vtr.COMMAND_CODES[vtr.BACKOFF]
    for _ in range(200 * INTERVAL):
        await FallingEdge(env.dut.clk_i)
        word = as_int(probe)
        if word >= 0 and (word >> (vtr.COMMAND_W * c)) & ((1 << vtr.COMMAND_W) - 1) == code:
            held = env.cycle
            env.regulator.hold_ready = True
            env.regulator.withhold_ack.update(others)
            await env.cycles(BUSY_CYCLES)
            env.regulator.hold_ready = False
            env.regulator.withhold_ack.difference_update(others)
            return held
    return None


# =============================================================================
# Causes that clear the memory
# =============================================================================


async def remember(env: TopEnv, bench: VtrBench, c: int, problems: list[str], label: str) -> tuple[int, int]:
    """Memories at both entries: rest at entry 20, then at entry 16. Returns both trims."""
    if bench.last_sample.goal[c] != FAST:
        await move(env, c, FAST)
    trim_fast = await converge(env, bench, c, FAST, f"{label}, entry 20", problems)
    await move(env, c, SLOW)
    trim_slow = await converge(env, bench, c, SLOW, f"{label}, entry 16", problems)
    if trim_fast < 2 or trim_slow < 2:
        problems.append(f"{label}: memories {trim_fast} and {trim_slow} too shallow for the case")
    return trim_fast, trim_slow


async def no_climb(env: TopEnv, bench: VtrBench, c: int, entry: int, since: int, label: str,
                   problems: list[str]) -> None:
    """Settled at the entry from t = 0 with no memory step since the cause.

    TRIM and MEMORY read together must both equal the TrimLower decisions of
    the window loop since the cause, which is 0 unless a window has already
    ended at the entry.
    """
    await wait_until(env, lambda: settled_at(bench, c, entry), 8 * INTERVAL, f"{label}: settled at entry {entry}")
    done = await env.apb.read(regmap.PMC_VTR_STATUS(c))
    await bench.settle()
    trim, memory = trim_field(done.rdata), memory_field(done.rdata)
    # the window loop may still lower t at the old entry before the goal changes
    goal = next((cycle for cycle, entry_seen, _ in bench.memories[c] if cycle >= since and entry_seen == entry), since)
    lowers = [d for d in decisions_since(bench, c, goal, command=vtr.LOWER) if d[0] < done.sample]
    if trim != len(lowers) or memory != trim:
        problems.append(f"{label}: VTR_STATUS TRIM {trim} MEMORY {memory} read in cycle {done.sample} when "
                        f"settled at entry {entry}, expected {len(lowers)} from the window ends {lowers[:4]} "
                        f"(t since the cause {[item for item in bench.trims[c] if item[0] >= since][:6]})")
    await env.cycles(INTERVAL // 2)
    steps = decisions_since(bench, c, since, reason="memory_step")
    if steps:
        problems.append(f"{label}: memory steps {steps[:4]} after the memory was cleared")


@cocotb.test()
async def vtr_memory_backoff_emergency(dut):
    """A back-off or an emergency clears every memory, and the entry's own memory then takes the new t.

    Cluster 0 remembers a trim at entries 20 and 16 and rests at 16. A short
    warning backs the rail off: the memory is cleared in the cycle of the
    TrimBackoff, and once the back-off raise is acknowledged MEMORY reads the
    lowered t. The move to entry 20 finds no memory, and the return to entry
    16 climbs only to the lowered value. An emergency at entry 16 then clears
    the memory and leaves t and MEMORY at 0, and the move to entry 20 finds
    no memory.
    """
    c = 0
    env, bench, log = await memory_bench(dut, [c])
    await enable_trim(env, [c], window=WINDOW, backoff=BACKOFF, holdoff=HOLDOFF)
    problems: list[str] = []
    monitor = MONITORS_PER_CLUSTER * c + 5

    # back-off
    trim_fast, trim_slow = await remember(env, bench, c, problems, "before the back-off")
    since = env.cycle
    bench.forced[monitor] = WARNING_FORCED
    await env.cycles(4)
    bench.forced.pop(monitor)
    await wait_until(env, lambda: settled_at(bench, c, SLOW) and bench.trim_now(c) < trim_slow, 4 * INTERVAL,
                     "settled after the back-off")
    lowered = bench.trim_now(c)
    expected = vtr.backoff_trim(VID_SLOW, VID_SLOW - trim_slow, BACKOFF, trim_slow)
    trim, memory = await read_status(env, bench, c)
    edges = decisions_since(bench, c, since, reason="warning_edge")
    forgot = forgets_since(bench, c, since)
    LOG.info("back-off at entry %d: t %d to %d, MEMORY %d, forgets %s", SLOW, trim_slow, trim, memory, forgot)
    if trim != expected or memory != expected:
        problems.append(f"back-off: TRIM {trim} MEMORY {memory}, expected both {expected} from t {trim_slow}")
    if not edges or not forgot or forgot[0][0] != edges[0][0]:
        problems.append(f"back-off: warning edges {edges}, memory cleared {forgot}")
    since = await move(env, c, FAST)
    await no_climb(env, bench, c, FAST, since, "after the back-off", problems)
    await converge(env, bench, c, FAST, "after the back-off, entry 20", problems)
    figures = await arrive(env, bench, log, c, SLOW, lowered, "back to the lowered memory", problems)
    if figures["steps"] < 1:
        problems.append("the return to entry 16 had no memory left to climb to")
    if not problems:
        hit("top.vtr.memory", "forget_backoff")
        hit("top.vtr.memory", "lowered_by_backoff")

    # emergency
    failed = len(problems)
    await converge(env, bench, c, SLOW, "before the emergency", problems)
    if bench.memory.memory(c, FAST) == 0:
        await move(env, c, FAST)
        await converge(env, bench, c, FAST, "before the emergency, entry 20", problems)
        await move(env, c, SLOW)
        await converge(env, bench, c, SLOW, "before the emergency, entry 16", problems)
    since = env.cycle
    bench.forced[monitor] = EMERGENCY_FORCED
    await env.cycles(2)
    bench.forced.pop(monitor)
    await wait_until(env, lambda: settled_at(bench, c, SLOW, 0), 8 * INTERVAL, "settled after the emergency")
    trim, memory = await read_status(env, bench, c)
    clears = decisions_since(bench, c, since, reason="emergency")
    forgot = forgets_since(bench, c, since)
    LOG.info("emergency at entry %d: TRIM %d MEMORY %d, clears %s, forgets %s", SLOW, trim, memory, clears[:2], forgot)
    if trim != 0 or memory != 0:
        problems.append(f"emergency: TRIM {trim} MEMORY {memory}, expected 0")
    if not clears or not forgot or forgot[0][0] != clears[0][0]:
        problems.append(f"emergency: TrimClear {clears[:2]}, memory cleared {forgot}")
    since = await move(env, c, FAST)
    await no_climb(env, bench, c, FAST, since, "after the emergency", problems)
    if len(problems) == failed:
        hit("top.vtr.memory", "forget_emergency")
        hit("top.vtr.memory", "lowered_by_emergency")
    await finish(env, bench, problems)


@cocotb.test()
async def vtr_memory_commit_timeouts(dut):
    """A commit of the table, a rail timeout and a divider timeout each clear the memory.

    Cluster 0 remembers a trim at entries 20 and 16 before each cause. The
    commit of its unchanged table at entry 16 leaves MEMORY at 0 and the move
    to entry 20 finds no memory. A move to entry 20 whose untrimmed raise is
    never acknowledged fires the acknowledge timeout, and one whose divider
    raise is never acknowledged fires the divider timeout. MEMORY of entry 20
    reads its trim before the timeout and 0 after it, and after the error
    clear the domain settles at entry 20 with no climb.
    """
    c = 0
    env, bench, log = await memory_bench(dut, [c])
    await enable_trim(env, [c], window=WINDOW)
    problems: list[str] = []

    # commit
    await remember(env, bench, c, problems, "before the commit")
    failed = len(problems)
    since = env.cycle
    await write(env, "PST_DONE", 1 << c)
    await write(env, "PST_COMMIT", 1 << c)
    await wait_until(env, lambda: bool(bench.memory_actions[c]) and bench.memory_actions[c][-1][0] >= since
                     and bench.memory_actions[c][-1][1] in ("commit", "commit_done"), 4 * INTERVAL,
                     "the commit's clear")
    for _ in range(200):
        if (await read(env, "PST_DONE")) >> c & 1:
            break
        await env.cycles(16)
    else:
        problems.append("commit not done")
    await no_climb(env, bench, c, SLOW, since, "after the commit, entry 16", problems)
    requests = [r.vid for r in log.rail_requests(c, since)]
    if requests[:1] != [VID_SLOW]:
        problems.append(f"commit: rail requests {requests}, expected the untrimmed {VID_SLOW} first")
    since = await move(env, c, FAST)
    await no_climb(env, bench, c, FAST, since, "after the commit", problems)
    if len(problems) == failed:
        hit("top.vtr.memory", "forget_commit")

    # rail timeout on the untrimmed raise of a move up
    trim_fast, _ = await remember(env, bench, c, problems, "before the rail timeout")
    failed = len(problems)
    await write(env, "SEQ_ACK_TIMEOUT", 64)
    env.regulator.withhold_ack.add(c)
    since = await move(env, c, FAST)
    await wait_until(env, lambda: bench.last_sample.goal[c] == FAST, 4 * INTERVAL, "the goal change")
    _, before = await read_status(env, bench, c)
    bit = 1 << (regmap.PMC_SEQ_ERR_ACK_LSB + c)
    await wait_until(env, lambda: bench.last_sample.timeouts[c][0], 8 * INTERVAL, "the acknowledge timeout")
    _, after = await read_status(env, bench, c)
    forgot = forgets_since(bench, c, since)
    LOG.info("rail timeout: MEMORY %d before and %d after, forgets %s", before, after, forgot)
    if before != trim_fast or after != 0 or not forgot:
        problems.append(f"rail timeout: MEMORY {before} before and {after} after the timeout, expected {trim_fast} "
                        f"and 0, forgets {forgot}")
    env.regulator.withhold_ack.discard(c)
    await env.cycles(40)
    clear = await write(env, "SEQ_ERROR", bit)
    await no_climb(env, bench, c, FAST, clear, "after the rail timeout", problems)
    await write(env, "SEQ_ACK_TIMEOUT", regmap.PMC_SEQ_TIMEOUT_RESET)
    if len(problems) == failed:
        hit("top.vtr.memory", "forget_rail_timeout")

    # divider timeout on the raise of a move up
    trim_fast, _ = await remember(env, bench, c, problems, "before the divider timeout")
    failed = len(problems)
    await write(env, "SEQ_DIV_TIMEOUT", 64)
    env.clock_generator.withhold.add(c)
    since = await move(env, c, FAST)
    await wait_until(env, lambda: any(value == DIVIDER_FAST for _, value in log.divider_requests(c, since)),
                     8 * INTERVAL, "the divider raise")
    _, before = await read_status(env, bench, c)
    await wait_until(env, lambda: bench.last_sample.timeouts[c][1], 8 * INTERVAL, "the divider timeout")
    _, after = await read_status(env, bench, c)
    forgot = forgets_since(bench, c, since)
    LOG.info("divider timeout: MEMORY %d before and %d after, forgets %s", before, after, forgot)
    if before != trim_fast or after != 0 or not forgot:
        problems.append(f"divider timeout: MEMORY {before} before and {after} after the timeout, expected "
                        f"{trim_fast} and 0, forgets {forgot}")
    env.clock_generator.withhold.discard(c)
    await env.cycles(40)
    clear = await write(env, "SEQ_ERROR", 1 << (regmap.PMC_SEQ_ERR_DIV_LSB + c))
    await no_climb(env, bench, c, FAST, clear, "after the divider timeout", problems)
    await write(env, "SEQ_DIV_TIMEOUT", regmap.PMC_SEQ_TIMEOUT_RESET)
    if len(problems) == failed:
        hit("top.vtr.memory", "forget_divider_timeout")
    await finish(env, bench, problems)


@cocotb.test()
async def vtr_memory_disable_limit(dut):
    """Disabling trimming clears the memory, and VTR_LIMIT can change only then.

    Cluster 0 remembers a trim at entries 20 and 16. A VTR_LIMIT write while
    enabled is refused and leaves the memory, so the move to entry 20 still
    climbs. With trimming disabled MEMORY reads 0, and after enabling again
    the move to entry 20 finds no memory. Then L is written while disabled,
    after the raise to the table VID, and again the memory is gone.
    """
    c = 0
    env, bench, log = await memory_bench(dut, [c])
    await enable_trim(env, [c], window=WINDOW)
    problems: list[str] = []

    # refused write while enabled, then the memory still climbs
    trim_fast, _ = await remember(env, bench, c, problems, "before the refused limit")
    done = await env.apb.write(regmap.PMC_VTR_LIMIT(c), LIMIT - 1)
    if not done.error:
        problems.append("VTR_LIMIT write accepted while trimming is enabled")
    await arrive(env, bench, log, c, FAST, trim_fast, "after the refused limit", problems)

    # disable and enable
    failed = len(problems)
    await remember(env, bench, c, problems, "before the disable")
    since = await write(env, f"VTR_CTRL[{c}]", 0)
    await env.cycles(8)
    await bench.settle()
    trim, memory = await read_status(env, bench, c)
    if trim != 0 or memory != 0 or not forgets_since(bench, c, since):
        problems.append(f"disabled: TRIM {trim} MEMORY {memory}, expected 0 and the memory cleared")
    await wait_untrimmed(env, bench, c)
    await write(env, f"VTR_CTRL[{c}]", 1)
    since = await move(env, c, FAST)
    await no_climb(env, bench, c, FAST, since, "after the disable", problems)
    if len(problems) == failed:
        hit("top.vtr.memory", "forget_disable")

    # limit written while disabled
    failed = len(problems)
    await remember(env, bench, c, problems, "before the limit")
    await write(env, f"VTR_CTRL[{c}]", 0)
    await wait_untrimmed(env, bench, c)
    await write(env, f"VTR_LIMIT[{c}]", LIMIT - 1)
    await write(env, f"VTR_CTRL[{c}]", 1)
    since = await move(env, c, FAST)
    await no_climb(env, bench, c, FAST, since, "after the limit", problems)
    if len(problems) == failed:
        hit("top.vtr.memory", "forget_limit")
    await finish(env, bench, problems)


async def wait_untrimmed(env: TopEnv, bench: VtrBench, c: int) -> None:
    for _ in range(400):
        status = await read(env, f"VTR_STATUS[{c}]")
        if status & 0x1F == 0 and (status >> regmap.PMC_VTR_IMPLIED_LSB) & 0xFF == 0:
            return
        await env.cycles(16)
    raise AssertionError(f"VTR_STATUS[{c}] never read TRIM 0 and IMPLIED 0")


# =============================================================================
# Droop busy at a return, and reset in mid-climb
# =============================================================================


@cocotb.test()
async def vtr_memory_droop_busy_at_return(dut):
    """An emergency as the domain returns to a remembered entry: no step while busy, the loop after idle.

    Cluster 0 remembers a trim at entry 20 and moves to it from entry 16. An
    emergency comes as the untrimmed raise is acknowledged, before the
    divider raise. Its TrimClear clears the memory and the droop response
    stays busy through its hold and release. While busy no TrimLower is
    issued, no rail request goes below the untrimmed VID and the divider is
    not raised. Once idle the domain settles untrimmed, and t rises again only
    at window ends, never by a memory step.
    """
    c = 0
    env, bench, log = await memory_bench(dut, [c])
    await enable_trim(env, [c], window=WINDOW, holdoff=0)
    problems: list[str] = []
    await remember(env, bench, c, problems, "before the return")
    monitor = MONITORS_PER_CLUSTER * c + 5
    since = await move(env, c, FAST)
    await wait_until(env, lambda: any(r.vid == VID_FAST and r.accepted for r in log.rail_requests(c, since)),
                     4 * INTERVAL, "the untrimmed raise")
    bench.forced[monitor] = EMERGENCY_FORCED
    await env.cycles(2)
    bench.forced.pop(monitor)
    await wait_until(env, lambda: settled_at(bench, c, FAST), 16 * INTERVAL, "settled after the droop")
    await bench.settle()
    settled = max(cycle for cycle, state in bench.settled_cycles[c] if state)
    await env.cycles(3 * INTERVAL)
    await bench.settle()

    busy = [cycle for cycle, state in bench.model_busy[c] if cycle >= since]
    idle = next((cycle for cycle, state in bench.model_busy[c] if cycle > (busy[0] if busy else since) and not state),
                None)
    lowers = decisions_since(bench, c, since, command=vtr.LOWER)
    requests = log.rail_requests(c, since)
    dividers = log.divider_requests(c, since)
    LOG.info("droop at the return: busy from %s to %s, settled %d, TrimLower %s, requests %s, dividers %s",
             busy[:1], idle, settled, lowers[:4], [(r.vid, r.raised) for r in requests], dividers)
    if not busy or idle is None:
        problems.append(f"the droop response was not busy and idle again ({bench.model_busy[c][-4:]})")
    else:
        start = busy[0]
        if any(start <= cycle < idle for cycle, _, _ in lowers):
            problems.append(f"TrimLower while the droop response was busy: {lowers[:4]}")
        if any(start <= r.raised < idle and r.vid < VID_FAST for r in requests):
            problems.append(f"rail decrease while busy: {[(r.vid, r.raised) for r in requests]}")
        if any(start <= cycle < idle for cycle, _ in dividers):
            problems.append(f"divider raised while busy: {dividers}")
    if any(reason == "memory_step" for _, _, reason in lowers):
        problems.append(f"memory steps after the emergency: {lowers[:4]}")
    if not lowers or any(cycle < settled for cycle, _, _ in lowers):
        problems.append(f"no TrimLower at a window end after the domain settled in cycle {settled}: {lowers[:4]}")
    if not decisions_since(bench, c, since, reason="emergency"):
        problems.append("no emergency TrimClear")
    if not problems:
        hit("top.vtr.memory", "busy_at_return")
    await finish(env, bench, problems)


@cocotb.test()
async def vtr_memory_reset_mid_climb(dut):
    """Controller reset in the middle of a climb clears the memory; a read in the first cycle sees it.

    Cluster 0 remembers a trim at entries 20 and 16 and moves up to entry 20.
    With the second climb request on the rail the controller is reset. An
    APB read of VTR_STATUS set up in cycle 0 completes in cycle 1 and reads
    0. After the bring-up the domain returns to entry 20 and to entry 16
    without a memory step.
    """
    c = 0
    env, bench, log = await memory_bench(dut, [c])
    await enable_trim(env, [c], window=WINDOW)
    problems: list[str] = []
    trim_fast, _ = await remember(env, bench, c, problems, "before the reset")
    since = await move(env, c, FAST)
    await wait_until(env, lambda: len([r for r in log.rail_requests(c, since) if r.accepted and r.vid < VID_FAST])
                     >= 2, 8 * INTERVAL, "the second climb request")
    climbed = [r.vid for r in log.rail_requests(c, since)]
    await env.clock_reset.assert_reset()
    await env.cycles(5)
    await RisingEdge(dut.clk_i)
    await Timer(200, unit="ps")
    cycle0 = env.clock_reset.begin_release()
    completion, error, data = await raw_apb(env, cycle0, regmap.PMC_VTR_STATUS(c), write=False)
    expected = vtr.status_word(0, 0, 0)
    cycles = apb_timing.completion(0, regmap.PMC_VTR_STATUS(c), write=False, error=False)
    LOG.info("reset in the climb %s: first-cycle VTR_STATUS completed in cycle %d with 0x%08X", climbed,
             completion - cycle0, data & MASK32)
    if not cycles.allows(completion - cycle0) or error != 0 or data != expected:
        problems.append(f"first-cycle read of VTR_STATUS: completed in cycle {completion - cycle0}, PSLVERR {error}, "
                        f"data 0x{data & MASK32:08X}, expected cycle {cycles}, 0, 0x{expected:08X}")
    elif len(climbed) >= 3:
        hit("top.vtr.memory", "first_cycle_access")

    # bring-up after the reset, then both entries without a climb
    bench.committed[c] = False
    restart = env.cycle
    await prepare(env, bench, [c], FAST)
    await enable_trim(env, [c], window=WINDOW)
    await no_climb(env, bench, c, FAST, restart, "after the reset, entry 20", problems)
    since = await move(env, c, SLOW)
    await wait_until(env, lambda: settled_at(bench, c, SLOW), 8 * INTERVAL, "settled at entry 16")
    await env.cycles(INTERVAL // 2)
    if decisions_since(bench, c, restart, reason="memory_step"):
        problems.append("memory steps after the reset")
    if not problems:
        hit("top.vtr.memory", "forget_reset")
        hit("top.vtr.memory", "reset_mid_climb")
    await finish(env, bench, problems)
