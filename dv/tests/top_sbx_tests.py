# =============================================================================
# top_sbx_tests.py : socket budget exchange tests on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import os
import sys
from bisect import bisect_left, bisect_right
from collections import defaultdict
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import TopConfig, TopEnv, as_int  # noqa: E402
from env.exchange import ExchangeBoard  # noqa: E402
from pmc_model import INT, sbx  # noqa: E402
from pmc_model.limiter import REASON_PL1, LimiterConfig, LimiterModel  # noqa: E402

LOG = logging.getLogger("cocotb.top_sbx")
LOG.setLevel(logging.INFO)

WATTS = 1 << 7
PERIOD = 10
LEASE = 13
RETRY = sbx.RETRY_MIN
MASK32 = 0xFFFF_FFFF
BOARD_MASK = (1 << 18) - 1
CRC_MASK = 0xFF << 56
MEMBER_LOAD_MASK = ((1 << 32) - 1) << 13
LOST_BIT = 1 << 4
SAMPLE_SLACK = 3
BEAT_SLACK = 32
APPLY_SLACK = 4

OFFSETS = {
    "SBX_CTRL": lambda index: regmap.PMC_SBX_CTRL,
    "SBX_PERIOD": lambda index: regmap.PMC_SBX_PERIOD,
    "SBX_RETRY": lambda index: regmap.PMC_SBX_RETRY,
    "SBX_LEASE": lambda index: regmap.PMC_SBX_LEASE,
    "SBX_BOARD": lambda index: regmap.PMC_SBX_BOARD,
    "SBX_FLOOR": regmap.PMC_SBX_FLOOR,
    "SBX_CAP": regmap.PMC_SBX_CAP,
    "SBX_CLEAR": lambda index: regmap.PMC_SBX_CLEAR,
}


def settings(count: int, board: int, floors: list[int] | None = None, caps: list[int] | None = None,
             period: int = PERIOD, lease: int = LEASE, retry: int = RETRY) -> list[tuple]:
    """Writes that take an exchange from its reset settings to the given ones."""
    floors = floors or [sbx.F_MIN] * count
    caps = caps or [sbx.CAP_RESET] * count
    writes: list[tuple] = [("SBX_PERIOD", period), ("SBX_LEASE", lease), ("SBX_RETRY", retry)]
    writes += [("SBX_CAP", cap, member) for member, cap in enumerate(caps)]
    if board >= sbx.BOARD_RESET:
        writes.append(("SBX_BOARD", board))
    writes += [("SBX_FLOOR", floor, member) for member, floor in enumerate(floors)]
    if board < sbx.BOARD_RESET:
        writes.append(("SBX_BOARD", board))
    return writes


def kind_of(beat: int) -> int:
    return (beat >> 53) & 7


def masked(beat: int, lost: bool = True) -> int:
    beat &= ~CRC_MASK
    if kind_of(beat) in sbx.MEMBER_TYPES:
        beat &= ~MEMBER_LOAD_MASK
        if not lost:
            beat &= ~LOST_BIT
    return beat


def describe(beat: int) -> str:
    message = sbx.unpack(beat)
    name = sbx.TYPE_NAMES[message.kind]
    if message.kind in sbx.COORDINATOR_TYPES:
        return (f"{name} {message.src}->{message.dst} no {message.number} epoch {message.epoch} seq {message.seq} "
                f"grant 0x{message.grant:X} floor 0x{message.floor:X} lease {message.lease}")
    return (f"{name} {message.src}->{message.dst} no {message.number} epoch {message.epoch} seq {message.seq} "
            f"lost {message.lost}")


# =============================================================================
# Bench
# =============================================================================


class SbxBench:
    """pmc_top on a board of model sockets, with its exchange registers polled over APB."""

    def __init__(self, dut, socket: int, count: int, seed: int = 1, drop: float = 0.0, corrupt: float = 0.0,
                 delay: tuple[int, int] = (4, 200), smoothing: int = 8, watchdog: int = 3_000_000) -> None:
        config = TopConfig()
        config.watchdog_cycles = watchdog
        self.dut = dut
        self.env = TopEnv(dut, config)
        self.board = ExchangeBoard(dut, self.env.clock_reset, socket, count, seed, drop, corrupt, delay, smoothing)
        self.socket = socket
        self.count = count
        self.failures: list[str] = []
        self.figures: list[str] = []
        self.ceiling_samples: list[tuple[int, int]] = []
        self.status_samples: list[tuple[int, int]] = []
        self.polling = False
        self.poll_task = None
        self.cycle0 = 0
        self.resets: list[int] = []
        self.top_settings: list[tuple] = []
        self.own_average = 0

    # ---- basics ---------------------------------------------------------------

    @property
    def cycle(self) -> int:
        return self.env.cycle

    def fail(self, text: str) -> None:
        entry = f"cycle {self.cycle}: {text}"
        self.failures.append(entry)
        LOG.error(entry)

    def expect(self, condition: bool, text: str) -> None:
        if not condition:
            self.fail(text)

    def figure(self, text: str) -> None:
        self.figures.append(text)
        LOG.info(text)

    async def cycles(self, count: int) -> None:
        await self.env.cycles(count)

    async def start(self, top_settings: list[tuple], model_settings: list[tuple] | None = None,
                    enable: bool = True, models: bool = True) -> None:
        self.board.start()
        self.cycle0 = await self.env.start()
        self.board.start_shadow([], enable=False)
        self.top_settings = top_settings
        if models:
            for index in self.board.models:
                self.board.start_model(index, model_settings or top_settings)
        await self.program(top_settings, enable)
        self.start_polling()

    async def program(self, writes: list[tuple], enable: bool = True) -> None:
        for write in writes:
            await self.sbx_write(*write)
        if enable:
            await self.sbx_write("SBX_CTRL", 1)

    # ---- APB ------------------------------------------------------------------

    async def sbx_write(self, name: str, value: int, index: int = 0, expect_refused: bool | None = None) -> bool:
        """Write an exchange setting of pmc_top and mirror it to the shadow; returns PSLVERR."""
        completion = await self.env.apb.write(OFFSETS[name](index), value)
        self.board.mirror(completion.cycle, (name, value, index), completion.error)
        if expect_refused is None:
            self.expect(not completion.error, f"write {name}[{index}] = 0x{value:X}: PSLVERR")
        else:
            self.expect(completion.error == expect_refused,
                        f"write {name}[{index}] = 0x{value:X}: PSLVERR {int(completion.error)}, "
                        f"expected {int(expect_refused)}")
        return completion.error

    async def read(self, offset: int) -> int:
        completion = await self.env.apb.read(offset)
        self.expect(not completion.error, f"read 0x{offset:04X}: PSLVERR")
        return completion.rdata

    def start_polling(self) -> None:
        self.polling = True
        if self.poll_task is None:
            self.poll_task = cocotb.start_soon(self._poll())

    async def stop_polling(self) -> None:
        self.polling = False
        await self.env.apb.idle()

    async def _poll(self) -> None:
        while True:
            if not self.polling or self.env.clock_reset.in_reset:
                await RisingEdge(self.dut.clk_i)
                continue
            for offset, samples in ((regmap.PMC_SBX_MEMBER, self.ceiling_samples),
                                    (regmap.PMC_SBX_STATUS, self.status_samples)):
                completion = await self.env.apb.read(offset)
                if completion.error:
                    self.fail(f"poll read 0x{offset:04X}: PSLVERR")
                else:
                    samples.append((completion.sample, completion.rdata))

    # ---- reset ----------------------------------------------------------------

    async def reset_top(self, enable: bool = True, first_access: int = regmap.PMC_SBX_STATUS,
                        held: int | None = None) -> tuple[int, int]:
        """Reset pmc_top with an APB read set up in cycle 0, then program it again; held is a beat
        offered on its exchange input while the reset is asserted."""
        await self.stop_polling()
        async with self.env.apb.reserved():
            await self.env.clock_reset.assert_reset()
            if held is not None:
                self.board.inject(held)
            await self.env.cycles(8)
            cycle0 = await self.env.clock_reset.release_reset()
            self.board.start_shadow([], enable=False)
            self.board.shadow_writes.clear()
            result = await raw_read(self.env, cycle0, first_access)
        self.resets.append(cycle0)
        self.cycle0 = cycle0
        await self.program(self.top_settings, enable)
        self.start_polling()
        return cycle0, result

    # ---- observation ----------------------------------------------------------

    def ceiling_at(self, cycle: int) -> int | None:
        """Highest ceiling pmc_top can hold in the cycle, from the samples on both sides."""
        return bounded(self.ceiling_samples, cycle, 0xFFFF)

    def top_p_in_at(self, cycle: int) -> int | None:
        return bounded(self.status_samples, cycle, BOARD_MASK)

    async def wait_for(self, condition, limit: int, label: str, step: int = 64) -> int | None:
        start = self.cycle
        while self.cycle - start < limit:
            if condition():
                return self.cycle
            await self.cycles(step)
        self.fail(f"{label}: not within {limit} cycles")
        return None

    def latest(self, samples: list[tuple[int, int]], mask: int = MASK32) -> int | None:
        return samples[-1][1] & mask if samples else None

    # ---- checks over the whole run ---------------------------------------------

    def check_sum(self) -> int:
        """Sum of every socket's ceiling against the P_in of the coordinator, in every cycle."""
        checked = over = 0
        skip_until = -1
        resets = set(self.resets)
        sample_cycles = [sample for sample, _ in self.ceiling_samples]
        for now, in_reset, ceilings, _, model_p_in, _, _ in self.board.rows:
            if in_reset or now in resets:
                # C_in is F_min from reset until the first sample after it
                following = bisect_left(sample_cycles, now)
                skip_until = sample_cycles[following] if following < len(sample_cycles) else now
                top = sbx.F_MIN
            elif now <= skip_until:
                top = sbx.F_MIN
            else:
                top = self.ceiling_at(now)
            if top is None:
                continue
            p_in = model_p_in if self.socket != 0 else self.top_p_in_at(now)
            if p_in is None:
                continue
            total = top + sum(ceilings[index] for index in range(self.count) if index in ceilings)
            checked += 1
            if total > p_in:
                over += 1
                if over <= 5:
                    self.fail(f"cycle {now}: sum of ceilings 0x{total:X} (pmc_top 0x{top:X}, models "
                              f"{ {k: hex(v) for k, v in ceilings.items()} }) above P_in 0x{p_in:X}")
        if over:
            self.fail(f"sum of ceilings above P_in in {over} of {checked} cycles")
        self.expect(checked > 1000, f"only {checked} cycles checked for the sum of ceilings")
        return checked

    def check_shadow(self) -> tuple[int, int]:
        """pmc_top's ceiling and beats against the shadow socket of the reference model."""
        shadow = {row[0]: row[5] for row in self.board.rows if row[5] is not None}
        mismatches = compared = 0
        for sample, value in self.ceiling_samples:
            window = [shadow.get(cycle) for cycle in range(sample - SAMPLE_SLACK, sample + SAMPLE_SLACK + 1)]
            window = [value for value in window if value is not None]
            if not window or any(sample - SAMPLE_SLACK <= cycle <= sample + SAMPLE_SLACK for cycle in self.resets):
                continue
            compared += 1
            if value & 0xFFFF not in window:
                mismatches += 1
                if mismatches <= 5:
                    self.fail(f"SBX_MEMBER.CEILING 0x{value & 0xFFFF:X} in cycle {sample}, "
                              f"model 0x{window[len(window) // 2]:X}")
        if mismatches:
            self.fail(f"ceiling differs from the model in {mismatches} of {compared} samples")

        # P_in in force at the coordinator; with a count of one the model leaves P_in at its reset value,
        # and the specification does not say what SBX_STATUS then shows, so that case is not compared
        if self.socket == 0 and self.count > 1:
            shadow_p_in = {row[0]: row[6] for row in self.board.rows if row[6] is not None}
            wrong = 0
            for sample, value in self.status_samples:
                window = [shadow_p_in.get(cycle) for cycle in range(sample - SAMPLE_SLACK, sample + SAMPLE_SLACK + 1)]
                window = [value for value in window if value is not None]
                if not window or any(sample - SAMPLE_SLACK <= cycle <= sample + SAMPLE_SLACK for cycle in self.resets):
                    continue
                if value & BOARD_MASK not in window:
                    wrong += 1
                    if wrong <= 5:
                        self.fail(f"SBX_STATUS P_in 0x{value & BOARD_MASK:X} in cycle {sample}, "
                                  f"model 0x{window[len(window) // 2]:X}")
            if wrong:
                self.fail(f"P_in differs from the model in {wrong} of {len(self.status_samples)} samples")

        # beats by destination, in order
        seen, expected = defaultdict(list), defaultdict(list)
        for cycle, beat in self.board.top_tx:
            if (beat >> 56) != sbx.crc8(beat & ((1 << 56) - 1)):
                self.fail(f"beat with a bad CRC sent in cycle {cycle}: 0x{beat:016X}")
            seen[(beat >> 49) & 3].append((cycle, beat))
        for cycle, beat in self.board.shadow_tx:
            expected[(beat >> 49) & 3].append((cycle, beat))
        # the model's member sends a few cycles apart from pmc_top's, so LOST may differ next to a lease end
        lease_edges = [cycle for cycle, event in self.board.shadow_events if event[0] in ("lease", "apply")]
        beats = 0
        for dst in sorted(set(seen) | set(expected)):
            ours, theirs = seen[dst], list(expected[dst])
            beats += len(ours)
            # beats formed within a few cycles of each other may leave in either order
            for cycle, beat in ours:
                near_edge = any(abs(edge - cycle) <= BEAT_SLACK for edge in lease_edges)
                match = next((position for position, (model_cycle, model_beat) in enumerate(theirs[:4])
                              if masked(model_beat, not near_edge) == masked(beat, not near_edge)
                              and abs(model_cycle - cycle) <= BEAT_SLACK), None)
                if match is None:
                    model = "; ".join(f"{describe(b)} in cycle {c}" for c, b in theirs[:3]) or "none"
                    self.fail(f"beat to socket {dst} in cycle {cycle}: {describe(beat)}; model next: {model}")
                    break
                del theirs[match]
            else:
                late = [c for c, _ in theirs if c < self.board.rows[-1][0] - BEAT_SLACK]
                if late:
                    self.fail(f"{len(late)} beats to socket {dst} of the model not sent, first in cycle {late[0]}: "
                              f"{describe(next(b for c, b in theirs if c == late[0]))}")
        for text in self.board.write_mismatches[:5]:
            self.fail(f"register refusal against the model: {text}")
        return compared, beats

    def check_model_applies(self) -> int:
        """Every grant a model member applied was formed by pmc_top when it is the coordinator."""
        sent = {beat for _, beat in self.board.top_tx}
        applies = 0
        for cycle, index, event in self.board.events:
            if event[0] != "apply":
                continue
            applies += 1
            if self.socket == 0 and event[1] not in sent:
                self.fail(f"socket {index} applied a grant pmc_top never sent in cycle {cycle}")
        return applies

    def check_averages(self, board: int) -> int:
        """Sum of the averages of every socket against P_board, pmc_top's from LIM_PL1_AVERAGE samples."""
        over = 0
        for now, in_reset, _, averages, _, _, _ in self.board.rows:
            total = sum(averages[index] for index in range(self.count) if index in averages) + self.own_average
            if total > board:
                over += 1
                if over <= 3:
                    self.fail(f"cycle {now}: sum of averages 0x{total:X} above P_board 0x{board:X} {averages}")
        if over:
            self.fail(f"sum of averages above P_board in {over} of {len(self.board.rows)} cycles")
        return len(self.board.rows)

    def finish(self, shadow: bool = True, summed: bool = True) -> None:
        self.board.stop()
        checked = self.check_sum() if summed else 0
        compared, beats = self.check_shadow() if shadow else (0, 0)
        applies = self.check_model_applies()
        for text in self.board.ready_errors[:5]:
            self.fail(text)
        if len(self.board.ready_errors) > 5:
            self.fail(f"sbx_rx_tready_o wrong in {len(self.board.ready_errors)} cycles")
        self.figure(f"sbx checks: {checked} cycles summed, {compared} ceiling samples and {beats} beats "
                    f"against the model, {applies} model applies, {len(self.board.top_rx)} beats in, "
                    f"{self.board.held_in_reset} cycles with a beat held in reset")
        self.env.finish()
        dump = os.environ.get("PMC_SBX_DUMP")
        if dump:
            with open(dump, "w") as handle:
                for cycle, beat in self.board.top_tx:
                    handle.write(f"{cycle} top tx {describe(beat)}\n")
                for cycle, beat in self.board.shadow_tx:
                    handle.write(f"{cycle} model tx {describe(beat)}\n")
                for cycle, beat in self.board.top_rx:
                    handle.write(f"{cycle} top rx {describe(beat)}\n")
                for cycle, event in self.board.shadow_events:
                    handle.write(f"{cycle} model event {event[0]} {event[1:] if event[0] != 'apply' else describe(event[1])}\n")
                for cycle, value in self.status_samples:
                    handle.write(f"{cycle} top status 0x{value:08X}\n")
        path = os.environ.get("PMC_SBX_FIGURES_FILE")
        if path:
            with open(path, "a") as handle:
                for line in self.figures:
                    handle.write(line + "\n")
        assert not self.failures, f"{len(self.failures)} failures:\n" + "\n".join(self.failures[:20])


def bounded(samples: list[tuple[int, int]], cycle: int, mask: int) -> int | None:
    """Highest value a polled field can hold in a cycle: the larger of the samples on each side."""
    keys = [sample for sample, _ in samples]
    before = bisect_right(keys, cycle) - 1
    after = bisect_left(keys, cycle)
    if before < 0 or after >= len(samples):
        return None
    return max(samples[before][1] & mask, samples[after][1] & mask)


async def raw_read(env: TopEnv, setup_cycle: int, address: int) -> tuple[int, int]:
    """One APB read driven by hand with its setup phase in the given cycle; returns PSLVERR and PRDATA."""
    dut = env.dut
    await env.clock_reset.to_cycle(setup_cycle)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    dut.paddr_i.value = address
    dut.pstrb_i.value = 0
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        if as_int(dut.pready_o) == 1:
            result = (as_int(dut.pslverr_o), as_int(dut.prdata_o))
            await RisingEdge(dut.clk_i)
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            return result
    raise AssertionError("APB read after reset never completed")


# =============================================================================
# Expected state from the reference model
# =============================================================================


def targets(board: int, demands: list[int], floors: list[int], caps: list[int]) -> list[int]:
    return sbx.water_fill(board, demands, floors, caps)[1]


async def settle(bench: SbxBench, expected: dict[int, int], limit: int, label: str) -> int | None:
    """Wait until every model socket runs at its expected ceiling."""
    def done() -> bool:
        return all(bench.board.models[index].c_in == value for index, value in expected.items())
    cycle = await bench.wait_for(done, limit, f"{label}: models at {expected}")
    if cycle is None:
        seen = {index: bench.board.models[index].c_in for index in expected}
        bench.fail(f"{label}: model ceilings {seen}, expected {expected}")
    return cycle


async def top_demand(bench: SbxBench) -> int:
    """pmc_top's reported demand, as its own coordinator or its beats hold it."""
    if bench.socket == 0:
        return (await bench.read(regmap.PMC_SBX_DEMAND(0))) & 0xFFFF
    reports = [sbx.unpack(beat) for _, beat in bench.board.top_tx if kind_of(beat) == sbx.REPORT]
    return reports[-1].demand if reports else 0


# =============================================================================
# Grants up to the board power
# =============================================================================


async def grants_case(dut, socket: int, count: int) -> None:
    board = 200 * WATTS
    bench = SbxBench(dut, socket, count, seed=3)
    demands = {1: 60 * WATTS, 2: 150 * WATTS, 3: 30 * WATTS, 0: 90 * WATTS}
    for index in bench.board.models:
        bench.board.demands[index] = demands[index]
    top_settings = settings(count, board)
    await bench.start(top_settings)

    # every member granted its share of the board
    await bench.cycles(4 << PERIOD)
    own = await top_demand(bench)
    wanted = [own if index == socket else demands[index] for index in range(count)]
    shares = targets(board, wanted, [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
    expected = {index: shares[index] for index in bench.board.models}
    await settle(bench, expected, 40 << PERIOD, "grants")
    await bench.cycles(2 << PERIOD)
    ceiling = bench.latest(bench.ceiling_samples, 0xFFFF)
    bench.expect(ceiling == shares[socket], f"pmc_top ceiling 0x{ceiling:X}, model share 0x{shares[socket]:X}")
    status = await bench.read(regmap.PMC_SBX_STATUS)
    bench.expect(status >> regmap.PMC_SBX_STATUS_COUNT_LSB & 7 == count, f"SBX_STATUS 0x{status:08X}: count")
    bench.expect(bool(status & regmap.PMC_SBX_STATUS_COORDINATOR) == (socket == 0), f"SBX_STATUS 0x{status:08X}")
    bench.expect(bool(status & regmap.PMC_SBX_STATUS_ACTIVE), f"SBX_STATUS 0x{status:08X}: not active")
    grants = await bench.read(regmap.PMC_SBX_GRANTS)
    bench.expect(grants >= 1, f"SBX_GRANTS {grants} after the member was granted")
    bench.figure(f"sbx grants: socket {socket} count {count} shares {[hex(s) for s in shares]} "
                 f"own demand 0x{own:X} grants {grants}")

    bench.finish()


@cocotb.test()
async def coordinator_grants(dut):
    await grants_case(dut, 0, 3)


@cocotb.test()
async def member_grants(dut):
    await grants_case(dut, 1, 2)


# =============================================================================
# Board power written tenfold down, then up
# =============================================================================


async def wait_p_in(bench: SbxBench, value: int, limit: int) -> int | None:
    def seen() -> bool:
        return bench.latest(bench.status_samples, BOARD_MASK) == value
    return await bench.wait_for(seen, limit, f"P_in 0x{value:X}", step=16)


async def counted_sum(bench: SbxBench) -> int:
    total = 0
    for member in range(bench.count):
        total += (await bench.read(regmap.PMC_SBX_GRANT(member))) >> regmap.PMC_SBX_GRANT_COUNTED_LSB
    return total


@cocotb.test()
async def board_tenfold(dut):
    count, high, low = 4, 400 * WATTS, 40 * WATTS
    bench = SbxBench(dut, 0, count, seed=5)
    for index in bench.board.models:
        bench.board.demands[index] = 120 * WATTS
    await bench.start(settings(count, high))
    shares = targets(high, [0] + [120 * WATTS] * 3, [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
    await settle(bench, {index: shares[index] for index in bench.board.models}, 40 << PERIOD, "400 W")
    await bench.cycles(2 << PERIOD)

    # a tenfold cut waits in SBX_BOARD until the counted sum meets it
    written = bench.cycle
    await bench.sbx_write("SBX_BOARD", low)
    counted = await counted_sum(bench)
    p_in = (await bench.read(regmap.PMC_SBX_STATUS)) & BOARD_MASK
    bench.expect(p_in == high or counted <= low, f"P_in 0x{p_in:X} with the counted sum 0x{counted:X} after the cut")
    forced = await wait_p_in(bench, low, 40 << PERIOD)
    shares = targets(low, [0] + [120 * WATTS] * 3, [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
    await settle(bench, {index: shares[index] for index in bench.board.models}, 20 << PERIOD, "40 W")
    counted = await counted_sum(bench)
    bench.expect(counted <= low, f"counted sum 0x{counted:X} above the 40 W in force")
    bench.figure(f"sbx board: 40 W in force {forced - written if forced else None} cycles after the write, "
                 f"counted 0x{counted:X}")

    # a raise is in force at once
    written = bench.cycle
    await bench.sbx_write("SBX_BOARD", high)
    forced = await wait_p_in(bench, high, 64)
    shares = targets(high, [0] + [120 * WATTS] * 3, [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
    await settle(bench, {index: shares[index] for index in bench.board.models}, 40 << PERIOD, "400 W again")
    bench.figure(f"sbx board: 400 W in force {forced - written if forced else None} cycles after the write")
    bench.finish()


# =============================================================================
# A busy socket takes an idle socket's budget
# =============================================================================


@cocotb.test()
async def busy_takes_idle(dut):
    count, board = 3, 160 * WATTS
    bench = SbxBench(dut, 0, count, seed=7)
    bench.board.demands.update({1: 150 * WATTS, 2: 150 * WATTS})
    await bench.start(settings(count, board))
    shares = targets(board, [0, 150 * WATTS, 150 * WATTS], [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
    await settle(bench, {1: shares[1], 2: shares[2]}, 40 << PERIOD, "both busy")
    await bench.cycles(2 << PERIOD)

    # socket 2 goes idle: its decrease first, then socket 1's raise once socket 2's average has fallen
    changed = bench.cycle
    bench.board.demands[2] = sbx.F_MIN
    shares = targets(board, [0, 150 * WATTS, sbx.F_MIN], [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
    bound = 2 * (1 << PERIOD) + 2 * sbx.D_LINK
    lowered = await settle(bench, {2: shares[2]}, bound, "idle socket lowered")
    fallen = await bench.wait_for(lambda: bench.board.averages[2] >> 16 <= shares[2], 40 << PERIOD,
                                  "idle socket's average")
    raised = await settle(bench, {1: shares[1]}, bound + (1 << PERIOD), "busy socket raised")
    if lowered and fallen and raised:
        bench.figure(f"sbx busy: lowered after {lowered - changed}, average down after {fallen - changed}, "
                     f"raised {raised - fallen} cycles after that, bound {bound + (1 << PERIOD)}")
    bench.finish()


# =============================================================================
# Every message type lost once and repeated once
# =============================================================================


class LossFilter:
    """Drops the first beat of each type on the link and sends the second twice."""

    def __init__(self, kinds: tuple[int, ...]) -> None:
        self.seen = defaultdict(int)
        self.kinds = kinds
        self.log: list[str] = []

    def __call__(self, src: int, dst: int, beat: int, now: int):
        kind = kind_of(beat)
        if kind not in self.kinds:
            return None
        self.seen[kind] += 1
        if self.seen[kind] == 1:
            self.log.append(f"{sbx.TYPE_NAMES[kind]} lost in cycle {now}")
            return "drop"
        if self.seen[kind] == 2:
            self.log.append(f"{sbx.TYPE_NAMES[kind]} repeated in cycle {now}")
            return "repeat"
        return None

    def missing(self) -> list[str]:
        return [sbx.TYPE_NAMES[kind] for kind in self.kinds if self.seen[kind] < 2]


async def loss_case(dut, socket: int) -> None:
    count, board = 2, 100 * WATTS
    bench = SbxBench(dut, socket, count, seed=11)
    other = 1 - socket
    bench.board.demands[other] = 80 * WATTS
    loss = LossFilter(tuple(range(1, 8)))
    bench.board.channel.filter = loss
    await bench.start(settings(count, board))

    # demand steps give grants, ACKs and echoes; a disable and enable of each side gives LEAVE and JOIN
    for demand in (80, 30, 70, 40):
        bench.board.demands[other] = demand * WATTS
        await bench.cycles(8 << PERIOD)
        own = await top_demand(bench)
        wanted = [own, demand * WATTS] if socket == 0 else [demand * WATTS, own]
        shares = targets(board, wanted, [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
        await settle(bench, {other: shares[other]}, 30 << PERIOD, f"demand {demand} W")
        if demand in (30, 70):
            if socket == 0:
                bench.board.models[other].write("SBX_CTRL", 0)
                await bench.cycles(2 << PERIOD)
                bench.board.models[other].write("SBX_CTRL", 1)
            else:
                await bench.sbx_write("SBX_CTRL", 0)
                await bench.cycles(2 << PERIOD)
                await bench.sbx_write("SBX_CTRL", 1)
    for _ in range(3):
        if not loss.missing():
            break
        await bench.cycles(4 << PERIOD)
    bench.expect(not loss.missing(), f"types never lost and repeated: {loss.missing()}")
    for line in loss.log:
        bench.figure(f"sbx loss: {line}")
    bench.finish()


@cocotb.test()
async def loss_once_coordinator(dut):
    await loss_case(dut, 0)


@cocotb.test()
async def loss_once_member(dut):
    await loss_case(dut, 1)


# =============================================================================
# Loss in one direction and lease expiry
# =============================================================================


async def one_direction_case(dut, socket: int, both: bool) -> None:
    count, board = 2, 100 * WATTS
    bench = SbxBench(dut, socket, count, seed=13)
    other = 1 - socket
    bench.board.demands[other] = 70 * WATTS
    await bench.start(settings(count, board))
    shares = targets(board, [0, 70 * WATTS] if socket == 0 else [70 * WATTS, 0], [sbx.F_MIN] * 2, [sbx.CAP_RESET] * 2)
    await settle(bench, {other: shares[other]}, 40 << PERIOD, "before the cut")
    await bench.cycles(2 << PERIOD)
    await bench.env.apb.write(regmap.PMC_GLB_INT_STATUS, MASK32)
    await bench.sbx_write("SBX_CLEAR", 1)

    # coordinator to member cut (and member to coordinator too with both), longer than a lease
    channel = bench.board.channel
    channel.up[(0, 1)] = False
    if both:
        channel.up[(1, 0)] = False
    cut = bench.cycle
    if socket == 1:
        await lease_end_case(bench)
    await bench.cycles(3 << LEASE)
    member = bench.board.models.get(1)
    losses = await bench.read(regmap.PMC_SBX_LEASE_LOSSES)
    status = await bench.read(regmap.PMC_SBX_STATUS)
    interrupts = await bench.read(regmap.PMC_GLB_INT_STATUS)
    bench.expect(losses == 1, f"SBX_LEASE_LOSSES {losses} after the cut, expected 1")
    bench.expect(bool(interrupts >> INT["SBX_LEASE"] & 1), f"INT_STATUS 0x{interrupts:X}: no SBX_LEASE")
    if socket == 0:
        outstanding = await bench.read(regmap.PMC_SBX_OUTSTANDING(1))
        state = outstanding >> regmap.PMC_SBX_OUTSTANDING_STATE_LSB & 3
        expected = bench.board.shadow.table[1].state
        bench.expect(state == expected, f"member 1 state {state} after the cut, model {expected}")
        bench.expect(member.lost and member.c_in == member.f_app, "model member kept its lease")
    else:
        bench.expect(bool(status & regmap.PMC_SBX_STATUS_LOST) and not status & regmap.PMC_SBX_STATUS_LEASE_LIVE,
                     f"SBX_STATUS 0x{status:08X} after the cut: lease still live")
        expiries = [event for _, index, event in bench.board.events if index == 0 and event[:2] == ("lease", "coordinator")]
        bench.expect(len(expiries) == 1, f"model coordinator expired member 1 {len(expiries)} times")
    bench.figure(f"sbx cut: socket {socket} both {both}: losses {losses}, status 0x{status:08X}")

    # the link back: a new epoch and the shares again
    channel.up[(0, 1)] = True
    channel.up[(1, 0)] = True
    await settle(bench, {other: shares[other]}, 40 << PERIOD, "after the cut")
    bench.figure(f"sbx cut: {bench.cycle - cut} cycles from the cut to the shares again")
    bench.finish()


async def lease_end_case(bench: SbxBench) -> None:
    """pmc_top as member: the cycle its lease runs out against the echoed report's send cycle."""
    shadow = bench.board.shadow
    await bench.cycles(2 * sbx.D_LINK // 4)
    expected = bench.cycle + shadow.lease_left() if shadow.lease_live else None
    if expected is None:
        bench.fail("model member has no live lease after the cut")
        return
    await bench.env.clock_reset.to_cycle(expected - 24)
    await bench.stop_polling()
    seen = None
    while bench.cycle < expected + 64:
        completion = await bench.env.apb.read(regmap.PMC_SBX_STATUS)
        bench.status_samples.append((completion.sample, completion.rdata))
        if completion.rdata & regmap.PMC_SBX_STATUS_LOST:
            seen = completion.sample
            break
    bench.start_polling()

    # the newest echo number taken before the lease ran out, and the cycle its report left pmc_top
    echoed = [sbx.unpack(beat).number for cycle, beat in bench.board.top_rx
              if kind_of(beat) in sbx.COORDINATOR_TYPES and cycle < expected]
    sent = [cycle for cycle, beat in bench.board.top_tx
            if kind_of(beat) in sbx.MEMBER_TYPES and sbx.unpack(beat).number == echoed[-1] and cycle < expected]
    latest = sent[-1] + (1 << LEASE) if sent else None
    bench.figure(f"sbx lease end: report {echoed[-1]} left pmc_top in cycle {sent[-1] if sent else None}, "
                 f"lease {LEASE}: run out by cycle {latest} at the latest, model {expected}, "
                 f"LOST first read in cycle {seen}")
    bench.expect(seen is not None and latest is not None and seen <= latest + 1,
                 f"member lease still live in cycle {seen - 1 if seen else None}, report {echoed[-1]} left in cycle "
                 f"{sent[-1] if sent else None}, so it runs out by cycle {latest}")


@cocotb.test()
async def one_direction_coordinator(dut):
    await one_direction_case(dut, 0, both=False)


@cocotb.test()
async def one_direction_member(dut):
    await one_direction_case(dut, 1, both=False)


@cocotb.test()
async def lease_expiry(dut):
    await one_direction_case(dut, 1, both=True)


# =============================================================================
# Resets of each side in mid-exchange
# =============================================================================


async def reset_case(dut, socket: int) -> None:
    count, board = 2, 100 * WATTS
    bench = SbxBench(dut, socket, count, seed=17, delay=(100, 900))
    other = 1 - socket
    bench.board.demands[other] = 80 * WATTS
    top_settings = settings(count, board)
    await bench.start(top_settings)
    wanted = [0, 80 * WATTS] if socket == 0 else [80 * WATTS, 0]
    shares = targets(board, wanted, [sbx.F_MIN] * 2, [sbx.CAP_RESET] * 2)
    await settle(bench, {other: shares[other]}, 40 << PERIOD, "before the resets")

    # a demand change puts grants and ACKs on the link, then pmc_top resets under them
    bench.board.demands[other] = 40 * WATTS
    sent = len(bench.board.top_tx)
    await bench.wait_for(lambda: len(bench.board.top_tx) > sent, 8 << PERIOD, "a beat in flight", step=8)

    # a beat offered in reset waits, and the first beat taken after it is taken in cycle 0
    kind = sbx.REPORT if socket == 0 else sbx.ECHO
    held = sbx.pack(sbx.Message(kind, other, socket, 3, 1, 0)) ^ (1 << 63)
    taken = len(bench.board.top_rx)
    cycle0, (error, data) = await bench.reset_top(held=held)
    after = [(cycle, beat) for cycle, beat in bench.board.top_rx[taken:] if cycle >= cycle0]
    held_at = [cycle for cycle, beat in after if beat == held]
    bench.expect(bool(after) and after[0][0] == cycle0 and bool(held_at),
                 f"first beat after the reset taken in cycle {after[0][0] if after else None}, "
                 f"the held beat in {held_at}, cycle 0 is {cycle0}")
    bench.expect(error == 0, f"SBX_STATUS read in cycle 0 after reset: PSLVERR {error}")
    bench.expect(data >= 0 and data >> regmap.PMC_SBX_STATUS_COUNT_LSB & 7 == count,
                 f"SBX_STATUS read in cycle 0 after reset: 0x{data & MASK32:08X}")
    bench.figure(f"sbx reset: pmc_top reset at cycle {cycle0}, first read 0x{data & MASK32:08X}")
    wanted = [0, 40 * WATTS] if socket == 0 else [40 * WATTS, 0]
    shares = targets(board, wanted, [sbx.F_MIN] * 2, [sbx.CAP_RESET] * 2)
    await settle(bench, {other: shares[other]}, 60 << PERIOD, "after the pmc_top reset")

    # the model socket resets under a demand change
    bench.board.demands[other] = 70 * WATTS
    await bench.cycles(1 << PERIOD)
    bench.board.start_model(other, top_settings)
    bench.figure(f"sbx reset: model socket {other} reset at cycle {bench.cycle}")
    wanted = [0, 70 * WATTS] if socket == 0 else [70 * WATTS, 0]
    shares = targets(board, wanted, [sbx.F_MIN] * 2, [sbx.CAP_RESET] * 2)
    await settle(bench, {other: shares[other]}, 60 << PERIOD, "after the model reset")
    bench.finish()


@cocotb.test()
async def reset_coordinator_side(dut):
    await reset_case(dut, 0)


@cocotb.test()
async def reset_member_side(dut):
    await reset_case(dut, 1)


# =============================================================================
# A donor whose average falls slowly
# =============================================================================


@cocotb.test()
async def slow_donor(dut):
    count, board = 3, 120 * WATTS
    bench = SbxBench(dut, 0, count, seed=19, smoothing=12)
    bench.board.demands.update({1: 110 * WATTS, 2: 110 * WATTS})
    await bench.start(settings(count, board))
    shares = targets(board, [0, 110 * WATTS, 110 * WATTS], [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
    await settle(bench, {1: shares[1], 2: shares[2]}, 40 << PERIOD, "both busy")
    await bench.cycles(8 << PERIOD)

    # socket 2 is cut to 10 W; socket 1 may rise only as socket 2's average falls
    changed = bench.cycle
    bench.board.demands[2] = 10 * WATTS
    shares = targets(board, [0, 110 * WATTS, 10 * WATTS], [sbx.F_MIN] * count, [sbx.CAP_RESET] * count)
    raised = await settle(bench, {1: shares[1], 2: shares[2]}, 80 << PERIOD, "after the cut")
    counted = (await bench.read(regmap.PMC_SBX_GRANT(2))) >> regmap.PMC_SBX_GRANT_COUNTED_LSB
    demand = await bench.read(regmap.PMC_SBX_DEMAND(2))
    bench.figure(f"sbx donor: raised {raised - changed if raised else None} cycles after the cut, donor counted "
                 f"0x{counted:X}, reported average 0x{demand >> 16:X}")
    own = await bench.read(regmap.PMC_LIM_PL1_AVERAGE)
    bench.expect(own == bench.own_average, f"pmc_top's LIM_PL1_AVERAGE 0x{own:X} with the controller off")
    bench.check_averages(board)
    bench.finish()


# =============================================================================
# Disable in every member state
# =============================================================================


async def member_view(bench: SbxBench) -> tuple[int, int, int]:
    status = await bench.read(regmap.PMC_SBX_STATUS)
    member = await bench.read(regmap.PMC_SBX_MEMBER)
    return status, member & 0xFFFF, member >> 16


@cocotb.test()
async def disable_every_state(dut):
    count, board = 2, 100 * WATTS
    bench = SbxBench(dut, 1, count, seed=23)
    bench.board.demands[0] = 40 * WATTS
    grants_held = [True]

    def hold_grants(src: int, dst: int, beat: int, now: int):
        return "drop" if grants_held[0] and dst == 1 and kind_of(beat) in (sbx.GRANT, sbx.RESYNC) else None
    bench.board.channel.filter = hold_grants
    await bench.start(settings(count, board))

    async def disable_and_check(label: str) -> None:
        leaves = sum(1 for _, beat in bench.board.top_tx if kind_of(beat) == sbx.LEAVE)
        await bench.sbx_write("SBX_CTRL", 0)
        await bench.cycles(1 << (LEASE - 3))
        status, ceiling, floor = await member_view(bench)
        left = sum(1 for _, beat in bench.board.top_tx if kind_of(beat) == sbx.LEAVE) - leaves
        bench.expect(ceiling == floor, f"{label}: ceiling 0x{ceiling:X} not at the floor 0x{floor:X} when disabled")
        bench.expect(not status & regmap.PMC_SBX_STATUS_RESYNCED, f"{label}: SBX_STATUS 0x{status:08X} resynced")
        bench.expect(left == 1, f"{label}: {left} LEAVE beats after the disable")
        bench.figure(f"sbx disable: {label}: ceiling 0x{ceiling:X}, floor 0x{floor:X}, LEAVE {left}")
        await bench.cycles(2 << PERIOD)
        await bench.sbx_write("SBX_CTRL", 1)

    # joined, no epoch yet
    await bench.cycles(3 << PERIOD)
    await disable_and_check("joined")

    # resynced, no grant applied
    grants_held[0] = False
    await bench.wait_for(lambda: bench.board.shadow.resynced, 20 << PERIOD, "resync", step=4)
    grants_held[0] = True
    await bench.cycles(1 << PERIOD)
    await disable_and_check("resynced")

    # active
    grants_held[0] = False
    shares = targets(board, [40 * WATTS, 0], [sbx.F_MIN] * 2, [sbx.CAP_RESET] * 2)
    await settle(bench, {0: shares[0]}, 40 << PERIOD, "active")
    await bench.cycles(4 << PERIOD)
    await disable_and_check("active")

    # lease lost
    await settle(bench, {0: shares[0]}, 40 << PERIOD, "active again")
    await bench.cycles(4 << PERIOD)
    bench.board.channel.up[(0, 1)] = False
    await bench.cycles(2 << LEASE)
    status, _, _ = await member_view(bench)
    bench.expect(bool(status & regmap.PMC_SBX_STATUS_LOST), f"SBX_STATUS 0x{status:08X}: lease not lost")
    await disable_and_check("lost")
    bench.board.channel.up[(0, 1)] = True
    await settle(bench, {0: shares[0]}, 40 << PERIOD, "back")
    bench.finish()


# =============================================================================
# Beats the receive checks drop
# =============================================================================


@cocotb.test()
async def bad_beats(dut):
    count, board = 2, 100 * WATTS
    bench = SbxBench(dut, 0, count, seed=29)
    bench.board.demands[1] = 50 * WATTS
    await bench.start(settings(count, board))
    await settle(bench, {1: targets(board, [0, 50 * WATTS], [sbx.F_MIN] * 2, [sbx.CAP_RESET] * 2)[1]},
                 40 << PERIOD, "before the bad beats")
    await bench.env.apb.write(regmap.PMC_GLB_INT_STATUS, MASK32)
    await bench.sbx_write("SBX_CLEAR", 1)

    good = sbx.pack(sbx.Message(sbx.REPORT, 1, 0, 3, 1, 0, 10 * WATTS, 20 * WATTS))
    cases = {
        "crc": good ^ (1 << 60),
        "dst": sbx.pack(sbx.Message(sbx.REPORT, 1, 2, 3, 1, 0, 10 * WATTS, 20 * WATTS)),
        "type": sbx.pack(sbx.Message(0, 1, 0, 3, 1, 0)),
        "src": sbx.pack(sbx.Message(sbx.REPORT, 3, 0, 3, 1, 0)),
        "direction": sbx.pack(sbx.Message(sbx.GRANT, 1, 0, 3, 1, 0, grant=400 * WATTS, floor=sbx.F_MIN, lease=20)),
    }
    for name, beat in cases.items():
        reason = sbx.drop_reason(beat, 0, count)
        bench.expect(reason == name, f"model drop reason {reason} for the {name} case")
        interrupts_before = await bench.read(regmap.PMC_GLB_INT_STATUS)
        dropped_before = await bench.read(regmap.PMC_SBX_DROPPED)
        bench.board.inject(beat)
        await bench.cycles(8)
        dropped = await bench.read(regmap.PMC_SBX_DROPPED)
        interrupts = await bench.read(regmap.PMC_GLB_INT_STATUS)
        bench.expect(dropped == dropped_before + 1, f"{name}: SBX_DROPPED {dropped_before} to {dropped}")
        bench.expect(bool(interrupts >> INT["SBX_DROP"] & 1) and not interrupts_before >> INT["SBX_DROP"] & 1,
                     f"{name}: INT_STATUS 0x{interrupts_before:X} to 0x{interrupts:X}")
        await bench.env.apb.write(regmap.PMC_GLB_INT_STATUS, 1 << INT["SBX_DROP"])
        bench.figure(f"sbx bad beat: {name} 0x{beat:016X} dropped, SBX_DROPPED {dropped}")
    bench.expect(bench.board.shadow.dropped == len(cases), f"shadow dropped {bench.board.shadow.dropped}")

    # disabled, every beat is taken and ignored without a count
    await bench.sbx_write("SBX_CTRL", 0)
    await bench.cycles(4)
    for beat in cases.values():
        bench.board.inject(beat)
    await bench.cycles(16)
    dropped = await bench.read(regmap.PMC_SBX_DROPPED)
    bench.expect(dropped == bench.board.shadow.dropped == len(cases),
                 f"SBX_DROPPED {dropped} after beats while disabled, model {bench.board.shadow.dropped}")
    await bench.sbx_write("SBX_CTRL", 1)
    await bench.cycles(8 << PERIOD)
    bench.finish()


# =============================================================================
# A single socket
# =============================================================================


@cocotb.test()
async def single_socket(dut):
    for strap in (1, 0, 6):
        bench = SbxBench(dut, 0, 1, seed=31) if strap == 1 else bench
        if strap == 1:
            await bench.start(settings(1, 300 * WATTS), models=False)
        else:
            await bench.stop_polling()
            dut.sbx_count_i.value = strap
            await bench.reset_top()
        await bench.env.apb.write(regmap.PMC_LIM_PL1, 77 * WATTS)
        bench.board.inject(sbx.pack(sbx.Message(sbx.REPORT, 1, 0, 3, 1, 0)))
        bench.board.inject(sbx.pack(sbx.Message(sbx.REPORT, 0, 0, 3, 1, 0)) ^ 1 << 62)
        await bench.cycles(4 << PERIOD)
        status = await bench.read(regmap.PMC_SBX_STATUS)
        dropped = await bench.read(regmap.PMC_SBX_DROPPED)
        limit = await bench.read(regmap.PMC_LIM_PL1)
        bench.expect(not status & regmap.PMC_SBX_STATUS_ACTIVE and status >> regmap.PMC_SBX_STATUS_COUNT_LSB & 7 == 1,
                     f"strap {strap}: SBX_STATUS 0x{status:08X}")
        bench.expect(not status & regmap.PMC_SBX_STATUS_COORDINATOR, f"strap {strap}: SBX_STATUS 0x{status:08X}")
        bench.expect(dropped == 0, f"strap {strap}: SBX_DROPPED {dropped}")
        bench.expect(limit == 77 * WATTS, f"strap {strap}: LIM_PL1 0x{limit:X}")
        bench.expect(not bench.board.top_tx, f"strap {strap}: {len(bench.board.top_tx)} beats sent")
        bench.figure(f"sbx single: strap {strap}: SBX_STATUS 0x{status:08X}, dropped {dropped}, "
                     f"{len(bench.board.top_tx)} beats sent")

    # P1 is LIM_PL1 exactly, above the uncore's draw, although the idle member's ceiling (F_min) is lower
    compared, bound, differed, _, budget = await limiter_ticks(bench, 100 * WATTS, 40, False)
    bench.expect(bound == 0, f"the PL1 loop bound in {bound} ticks under a 100 W LIM_PL1")
    bench.figure(f"sbx single: LIM_PL1 100 W, {compared} ticks compared, PL1 reason in {bound}, "
                 f"last budget 0x{budget:X}, the ceiling rule differs in {differed} ticks")
    bench.expect(not bench.board.top_tx, f"{len(bench.board.top_tx)} beats sent with a single socket")
    bench.finish(shadow=True, summed=False)


# =============================================================================
# The granted ceiling as the PL1 limit in force
# =============================================================================

UNCORE_DYN = 95_443               # about 50 W at 1.2 V
INTERVAL = regmap.PMC_PWE_INTERVAL_RESET
ESTIMATE_DELAY = 39
READ_DELAY = 165
HOTTEST = 0x800                   # no sensor record is sent
VINV_UNKNOWN = 36_409
DOMAINS = regmap.NUM_DOMAINS
PL1_ALPHA = 0x8000                # alpha 1/2, so the average reaches the limit within the run
PL1_KP = 0x000B4000
LIM_TICKS = 80
OWN_FLOOR = 20 * WATTS
STATUS_FLOOR = 1 << 3


async def next_boundary(bench: SbxBench) -> int:
    while True:
        await FallingEdge(bench.dut.clk_i)
        if as_int(bench.dut.interval_strobe_o) == 1:
            return bench.cycle


async def limiter_ticks(bench: SbxBench, pl1: int, ticks: int, ceiling_used: bool):
    """Uncore power only, every tick's LIM_BUDGET and LIM_STATUS against the limiter model.

    The model's P1 is the lower of LIM_PL1 and the model member's ceiling when
    ceiling_used is set, LIM_PL1 otherwise. A second model takes the other
    rule, so the run shows which one pmc_top follows.
    """
    limiter, other = LimiterModel(), LimiterModel()
    for model in (limiter, other):
        model.config.pl1 = pl1
        model.config.pl1_alpha = PL1_ALPHA
        model.config.gains["pl1_kp"] = PL1_KP
    for offset, value in ((regmap.PMC_PWE_UNCORE_DYN, UNCORE_DYN), (regmap.PMC_LIM_PL1, pl1),
                          (regmap.PMC_LIM_PL1_ALPHA, PL1_ALPHA), (regmap.PMC_LIM_PL1_KP, PL1_KP)):
        completion = await bench.env.apb.write(offset, value)
        bench.expect(not completion.error, f"write 0x{offset:04X}: PSLVERR")
    boundary = await next_boundary(bench)
    await bench.env.clock_reset.to_cycle(boundary + 100)
    limiter.disabled()
    other.disabled()
    await bench.env.apb.write(regmap.PMC_GLB_CTRL, regmap.PMC_CTRL_ENABLE)

    compared = bound = budget = differed = 0
    expected = unlimited = None
    for tick in range(ticks):
        boundary = await next_boundary(bench)
        await bench.env.clock_reset.to_cycle(boundary + READ_DELAY)
        low = await bench.read(regmap.PMC_PWE_PACKAGE_LO)
        high = await bench.read(regmap.PMC_PWE_PACKAGE_HI)
        budget = await bench.read(regmap.PMC_LIM_BUDGET)
        status = await bench.read(regmap.PMC_LIM_STATUS)
        power = high << 32 | low
        ceiling = next(row[5] for row in reversed(bench.board.rows) if row[0] <= boundary + ESTIMATE_DELAY)
        (limiter if ceiling_used else other).config.pl1 = min(pl1, ceiling)
        powers = [0] * (DOMAINS - 1) + [power]
        expected = limiter.estimate(power, powers, [VINV_UNKNOWN] * DOMAINS, True, HOTTEST, 0)
        unlimited = other.estimate(power, powers, [VINV_UNKNOWN] * DOMAINS, True, HOTTEST, 0)
        wanted = expected.reason | (STATUS_FLOOR if expected.floor_bind else 0)
        compared += 1
        differed += expected.budget != unlimited.budget
        bound += status & 7 == REASON_PL1
        bench.expect(budget == expected.budget and status & 0xF == wanted,
                     f"tick {tick}: LIM_BUDGET 0x{budget:X} LIM_STATUS 0x{status:X}, model 0x{expected.budget:X} "
                     f"0x{wanted:X} (other rule 0x{unlimited.budget:X})")
    bench.expect(differed > 0, f"the two rules gave the same budget in all {compared} ticks")
    return compared, bound, differed, unlimited, budget


async def limit_case(dut, socket: int) -> None:
    count, board = 2, 100 * WATTS
    other = 1 - socket
    bench = SbxBench(dut, socket, count, seed=37)
    bench.board.demands[other] = 60 * WATTS
    floors = [sbx.F_MIN] * count
    floors[socket] = OWN_FLOOR
    top_settings = settings(count, board, floors)
    await bench.start(top_settings, settings(count, board, floors))

    # pmc_top is granted its floor, as it reports no demand
    own = await top_demand(bench)
    shares = targets(board, [own, 60 * WATTS] if socket == 0 else [60 * WATTS, own], floors, [sbx.CAP_RESET] * 2)
    await settle(bench, {other: shares[other]}, 40 << PERIOD, "shares")
    await bench.wait_for(lambda: bench.latest(bench.ceiling_samples, 0xFFFF) == shares[socket], 20 << PERIOD,
                         f"pmc_top ceiling 0x{shares[socket]:X}")

    # only the uncore draws; LIM_PL1 stays far above the ceiling
    compared, bound, differed, unlimited, budget = await limiter_ticks(bench, 400 * WATTS, LIM_TICKS, True)
    bench.figure(f"sbx limit: socket {socket}: ceiling 0x{shares[socket]:X} below LIM_PL1 0x{400 * WATTS:X}, "
                 f"{compared} ticks compared, PL1 reason in {bound}, last budget 0x{budget:X}, "
                 f"without the ceiling 0x{unlimited.budget:X}, the rules differ in {differed} ticks")
    bench.expect(bound > 0, "the PL1 loop never bound at the ceiling")
    bench.finish()


@cocotb.test()
async def limit_coordinator(dut):
    await limit_case(dut, 0)


@cocotb.test()
async def limit_member(dut):
    await limit_case(dut, 1)
