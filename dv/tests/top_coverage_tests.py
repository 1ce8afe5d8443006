# =============================================================================
# top_coverage_tests.py : cocotb tests for coverage holes of pmc_top
# =============================================================================

from __future__ import annotations

import sys
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
import regmap  # noqa: E402
from env import TopEnv  # noqa: E402

MASK32 = 0xFFFF_FFFF


class Bench:
    """Environment plus the register model, with every mismatch collected."""

    def __init__(self, dut) -> None:
        self.env = TopEnv(dut)
        self.registers = model.RegisterModel()
        self.failures: list[str] = []

    def fail(self, text: str) -> None:
        self.failures.append(f"cycle {self.env.cycle}: {text}")

    async def write(self, address: int, data: int) -> None:
        expected = self.registers.write(address, data)
        seen = await self.env.apb.write(address, data)
        if seen.error != expected.error:
            self.fail(f"write 0x{address:04X} = 0x{data:08X}: PSLVERR {int(seen.error)}, expected {int(expected.error)}")

    async def read(self, address: int, expected: int | None = None) -> int:
        predicted = self.registers.read(address)
        seen = await self.env.apb.read(address)
        value = predicted.data if expected is None else expected
        if seen.error or value is None or seen.rdata != value:
            self.fail(f"read 0x{address:04X}: 0x{seen.rdata & MASK32:08X} error {int(seen.error)}, "
                      f"expected 0x{(value or 0) & MASK32:08X}")
        return seen.rdata

    def finish(self) -> None:
        self.env.finish()
        assert not self.failures, f"{len(self.failures)} mismatches:\n" + "\n".join(self.failures[:40])


# =============================================================================
# Clamped period registers
# =============================================================================


@cocotb.test()
async def coverage_periods_written_zero(dut):
    """Zero and oversized writes to the clamped estimator registers read back clamped."""
    bench = Bench(dut)
    await bench.env.start()

    for data in (0, 0x0000_0102, 0xFFFF_FFFF, 3, 0):
        for address in (regmap.PMC_PWE_TICK, regmap.PMC_PWE_THERMAL, regmap.PMC_PWE_INTERVAL):
            await bench.write(address, data)
            await bench.read(address)

    # the block keeps running its intervals at the clamped lengths
    await bench.env.cycles(3 * regmap.PMC_PWE_INTERVAL_RESET)
    bench.finish()


# =============================================================================
# Monitor calibration below zero
# =============================================================================


@cocotb.test()
async def coverage_monitor_offset_below_zero(dut):
    """A negative offset larger than the code saturates the calibrated code at 0."""
    bench = Bench(dut)
    await bench.env.start()
    monitors = model.MonitorModel()
    codes = [bench.env.config.monitor_code] * regmap.NUM_MONITORS

    # monitor 2 (core 1, cluster 0) reads code 5 with an offset of -128
    monitor, code, offset = 2, 5, 0x80
    await bench.write(regmap.PMC_MON_OFFSET(monitor), offset)
    monitors.write_offset(monitor, offset)
    codes[monitor] = code
    bench.env.monitors.set(monitor, code)

    for _ in range(8):
        monitors.step(codes, min_clear=False)
    await bench.env.cycles(8)
    core, cluster = monitor // 2, monitor // 16
    await bench.read(regmap.PMC_CPM_CORE_MIN(core), monitors.core_minimum(core))
    await bench.read(regmap.PMC_CPM_CLUSTER_MIN(cluster), monitors.cluster_minimum(cluster))

    # the minimum restarts from the live value after a clear
    await bench.write(regmap.PMC_CPM_MIN_CLEAR, 1)
    monitors.step(codes, min_clear=True)
    for _ in range(4):
        monitors.step(codes, min_clear=False)
    await bench.env.cycles(4)
    await bench.read(regmap.PMC_CPM_CORE_MIN(core), monitors.core_minimum(core))

    # an untouched core of the same cluster keeps the reset code
    await bench.read(regmap.PMC_CPM_CORE_MIN(core + 1), monitors.core_minimum(core + 1))
    if monitors.core_minimum(core) != 0:
        bench.fail(f"model gives core minimum 0x{monitors.core_minimum(core):04X}, not a saturated code")
    bench.finish()


# =============================================================================
# P-state table reads while a commit copies the same domain
# =============================================================================


@cocotb.test()
async def coverage_pstate_read_during_copy(dut):
    """Shadow reads of a domain whose commit is copying return the written words."""
    bench = Bench(dut)
    await bench.env.start()
    domain = 0

    for entry in range(regmap.NUM_PSTATES):
        vid, divider, power = min(30 + 2 * entry, 150), 8 + 4 * entry, 0x0200 + 0x40 * entry
        await bench.write(regmap.PMC_PSTATE_W0(domain, entry), (power << 16) | (divider << 8) | vid)
        await bench.write(regmap.PMC_PSTATE_W1(domain, entry), (0x4000 << 16) | 0x4000)

    await bench.write(regmap.PMC_GLB_PST_COMMIT, 1 << domain)
    for entry in range(0, regmap.NUM_PSTATES, 3):
        await bench.read(regmap.PMC_PSTATE_W0(domain, entry))
        await bench.read(regmap.PMC_PSTATE_W1(domain, entry))

    for _ in range(200):
        seen = await bench.env.apb.read(regmap.PMC_GLB_PST_COMMIT)
        if not seen.rdata & (1 << domain):
            break
        await bench.env.cycles(20)
    else:
        bench.fail("the P-state commit of domain 0 never completed")
    bench.finish()


# =============================================================================
# Thermal prediction below the range
# =============================================================================


@cocotb.test()
async def coverage_prediction_below_range(dut):
    """A fall that extrapolates below -256 degC saturates the prediction, checked cycle by cycle."""
    from top_thermal_tests import bring_up, drain, read_all, send, short_interval, wait_boundaries, write

    env, bench, _ = await bring_up(dut)
    await short_interval(env)
    await write(env, "TSN_SLOPE", 0xFFFF)
    sensors = range(32, 36)

    # gain 0 makes every sample the offset: 0, then -128 degC, then -256 degC
    for offset in (0, -1024, -2048):
        for sensor in sensors:
            await write(env, regmap.PMC_SENSOR_CAL(sensor), (offset & 0xFFF) << 16)
        for _ in range(8):
            for sensor in sensors:
                send(env, sensor, 0x400)
        await drain(env)
        await wait_boundaries(env, 2)
        await env.cycles(8)
        await read_all(env)

    await bench.settle()
    env.finish()
    bench.finish()


# =============================================================================
# PL2 and thermal loops naming the reason
# =============================================================================


async def limiter_ticks(dut, ticks: int, hottest: int, sensor_code: int | None = None, **limiter) -> list[int]:
    """Uncore power only, the limiter model run at every tick; returns the modelled reasons."""
    from top_capping_tests import Bench as CappingBench, budget_entries, check_limiter, domain_table, uncore_inputs
    from top_capping_tests import INTERVAL, UNCORE_DYN

    bench = CappingBench(dut)
    await bench.start()
    if sensor_code is not None:
        for _ in range(8):
            bench.env.thermal.send_nowait(0, sensor_code)
    tables = {d: domain_table(d) for d in (0, 1)}
    for domain, rows in tables.items():
        await bench.program_pstate(domain, rows)
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), 20)
    await bench.commit_pstate(0x3, tables)
    entries = budget_entries(cap=0x4000)
    await bench.program_budget(entries)
    await bench.commit_budget(entries)
    await bench.write(regmap.PMC_PWE_UNCORE_DYN, UNCORE_DYN)
    await bench.set_limiter(max_budget=0xC000, **limiter)
    bench.limiter.disabled()
    boundary = await bench.next_boundary(bench.cycle + 1)
    await bench.to_cycle(boundary + 100)
    bench.enable_cycle = await bench.enable()
    boundary += INTERVAL

    await bench.next_boundary(boundary)
    power, powers, reciprocals = uncore_inputs()
    reasons = []
    for index in range(ticks):
        bench.limiter.estimate(power, powers, reciprocals, True, hottest, bench.allocator.floor_sum)
        await bench.to_cycle(boundary + 200)
        await check_limiter(bench, f"tick {index}")
        reasons.append(bench.limiter.reason)
        boundary += INTERVAL
    bench.finish()
    return reasons


@cocotb.test()
async def coverage_pl2_binds(dut):
    """A PL2 limit of 40 W, above the 18 W of floors, under about 50 W of uncore power makes PL2 the reason.

    The PL2 weight is raised from its reset value (2^-10) to one half with a
    dead time of one interval, so the average crosses the limit within the
    run, and the proportional gain is zero, so the loop that binds at its
    limit is not driven down to the floors.
    """
    from pmc_model.limiter import REASON_PL2
    reasons = await limiter_ticks(dut, 12, 0x800, pl2=0x1400, pl2_kp=0, pl2_ki=0x1000, pl2_alpha=0x00208000)
    assert REASON_PL2 in reasons, f"the PL2 loop never bound: reasons {reasons}"


@cocotb.test()
async def coverage_thermal_binds(dut):
    """A temperature limit of 0 degC with one sensor at 50 degC makes thermal the reason."""
    from pmc_model.limiter import REASON_THERMAL
    reasons = await limiter_ticks(dut, 10, 400, sensor_code=400, temp=0, thermal_ki=0x1000)
    assert REASON_THERMAL in reasons, f"the thermal loop never bound: reasons {reasons}"


# =============================================================================
# Selection held by a pending commit
# =============================================================================


@cocotb.test()
async def coverage_selection_held_by_commit(dut):
    """A higher selection during a failing commit is held and taken after the answer."""
    from top_capping_tests import Bench as CappingBench, bring_up, check_selection, model_ticks, settle, shifted_table

    bench = CappingBench(dut)
    domain = 0
    requests = {domain: 5}
    await bring_up(bench, [domain], requests, max_budget=0xC000)
    budget = model_ticks(bench)
    await settle(bench, [domain])
    await check_selection(bench, requests, budget)

    # the new rows raise every VID, so the commit waits on an acknowledge that never comes
    await bench.set_timeouts(ack=3000)
    bench.env.regulator.withhold_ack.add(domain)
    rows = shifted_table(bench.active[domain], 2, 0)
    await bench.program_pstate(domain, rows)
    bench.pending[domain] = rows
    await bench.write(regmap.PMC_GLB_PST_COMMIT, 1 << domain)
    requests = {domain: regmap.NUM_PSTATES - 1}
    await bench.write(regmap.PMC_SEQ_REQUEST(domain), requests[domain])
    start = bench.cycle
    while await bench.read(regmap.PMC_GLB_PST_COMMIT) & (1 << domain):
        if bench.cycle - start > 20_000:
            bench.fail("the P-state commit is still pending after 20,000 cycles")
            break
        await bench.cycles(8)
    outcome = (await bench.pstate_outcomes(1 << domain, {domain: rows}))[domain]
    bench.expect(outcome == "failed", f"the commit answered {outcome}, expected failed")

    # once the error is cleared the held selection moves the domain up to its entry
    bench.env.regulator.withhold_ack.discard(domain)
    await bench.write(regmap.PMC_SEQ_ERROR, MASK32)
    await settle(bench, [domain])
    await check_selection(bench, requests, budget)
    bench.finish()


# =============================================================================
# Raise to the request without the margin
# =============================================================================


@cocotb.test()
async def coverage_raise_to_request(dut):
    """Raises to the request on a grant equal to its nominal power, which the hysteresis margin does not hold.

    The goal is read after the grant and before any other SEQ_STATE read, so
    the read shows the move from the entry of the read before it.
    """
    from pmc_model.sequencer import raise_threshold, select
    from top_capping_tests import (Bench as CappingBench, PASS_LENGTH, TICK_START_DELAY, bring_up, demands,
                                   model_ticks, settle)

    bench = CappingBench(dut)
    domain = 0
    requests = {domain: 5}
    await bring_up(bench, [domain], requests, max_budget=0xC000)
    budget = model_ticks(bench)
    rows = bench.active[domain]
    previous = 0

    for request in (5, 8):
        requests[domain] = request
        await bench.write(regmap.PMC_SEQ_REQUEST(domain), request)
        for _ in range(3):
            await bench.next_boundary(bench.cycle + 1)
        await bench.cycles(TICK_START_DELAY + PASS_LENGTH + 20)

        # grant capped at the request's nominal power, below the raise threshold of the request
        grant = (await bench.check_grants(budget, demands(bench, requests)))[domain]
        nominal = rows[request].nominal
        bench.expect(grant == nominal, f"request {request}: grant 0x{grant:X}, nominal power 0x{nominal:X}")
        threshold = raise_threshold(grant, regmap.PMC_SEQ_HYSTERESIS_RESET)
        bench.expect(nominal > threshold, f"request {request}: nominal 0x{nominal:X} fits the threshold "
                                          f"0x{threshold:X}, so the margin is not tested")
        expected = select(rows, request, grant, previous, regmap.PMC_SEQ_HYSTERESIS_RESET)
        bench.expect(expected == request, f"request {request}: the model selects {expected}")
        target = (await bench.state(domain))["target"]
        bench.expect(target == request, f"request {request}: goal entry {target} from {previous}")

        await settle(bench, [domain])
        await bench.check_settled(domain, request, rows)
        previous = request
    bench.finish()
