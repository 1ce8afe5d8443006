# =============================================================================
# gate_tests.py : tests of the synthesized pmc_top netlist
# =============================================================================

from __future__ import annotations

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import regmap
import top_capping_tests as capping
import top_estimator_tests as estimator
from env import RegulatorConfig, TopConfig, TopEnv
from env.margin import EMERGENCY_CODE, LOWER_TARGET, UPPER_TARGET, WARNING_CODE
from pmc_model import vtr
from pmc_model.droop import CLUSTERS, MONITORS_PER_CLUSTER
from top_droop_tests import DroopBench, read, set_thresholds, write
from top_vtr_tests import TABLES, settle_entries

LOG = logging.getLogger("cocotb.gate")

CLOCK_PERIOD_PS = 2500
RESET_CYCLES = 8
CHECK_CYCLES = 600

# Control outputs and the value each has while reset is asserted
CONTROL_OUTPUTS = {
    "pready_o":          0,
    "pslverr_o":         0,
    "irq_o":             0,
    "interval_strobe_o": 0,
    "tlm_tready_o":      0,
    "ths_tready_o":      0,
    "skip_ratio_o":      0,
    "throttle_o":        0,
    "div_req_o":         0,
    "vr_req_valid_o":    0,
    "crit_trip_o":       0,
}

IDLE_INPUTS = {
    "psel_i":          0,
    "penable_i":       0,
    "paddr_i":         0,
    "pwrite_i":        0,
    "pwdata_i":        0,
    "pstrb_i":         0,
    "pprot_i":         0,
    "tlm_tvalid_i":    0,
    "tlm_tdata_i":     0,
    "tlm_tlast_i":     0,
    "tlm_tid_i":       0,
    "tlm_tuser_i":     0,
    "ths_tvalid_i":    0,
    "ths_tdata_i":     0,
    "div_ack_i":       0,
    "div_ack_value_i": 0,
    "vr_req_ready_i":  0,
    "vr_ack_valid_i":  0,
    "vr_ack_rail_i":   0,
    "vr_ack_tag_i":    0,
    "vr_alert_i":      0,
    "issue_hint_i":    0,
}


def unknown_outputs(dut) -> list[str]:
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def gate_reset_from_x(dut):
    """Every flop starts unknown; reset leaves each control output known."""
    for name, value in IDLE_INPUTS.items():
        getattr(dut, name).value = value
    dut.mon_code_i.value = (1 << len(dut.mon_code_i)) - 1
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())

    failures = []
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk_i)
        for name in unknown_outputs(dut):
            failures.append(f"reset cycle {cycle}: {name} is {getattr(dut, name).value}")
        for name, expected in CONTROL_OUTPUTS.items():
            handle = getattr(dut, name)
            if handle.value.is_resolvable and int(handle.value) != expected:
                failures.append(f"reset cycle {cycle}: {name} is {int(handle.value):#x}, expected {expected:#x}")

    dut.rst_ni.value = 1
    known = 0
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk_i)
        unknown = unknown_outputs(dut)
        for name in unknown:
            failures.append(f"cycle {cycle} after release: {name} is {getattr(dut, name).value}")
        known += not unknown
    LOG.info("control outputs known in %d of %d cycles after release", known, CHECK_CYCLES)
    assert not failures, f"{len(failures)} unknown or wrong control outputs:\n" + "\n".join(failures[:40])


@cocotb.test()
async def gate_telemetry_estimate(dut):
    """Records of one cluster, three published intervals checked against the model."""
    harness = await estimator.bring_up(dut, seed=5, gap=0.1, clusters=[0])
    traffic = cocotb.start_soon(harness.traffic(anomalies=False, boundary_shots=False))
    for _ in range(3):
        await estimator.after_publish(harness)
        await harness.check_interval(energy=True)
    traffic.cancel()
    harness.finish()


@cocotb.test()
async def gate_budget_and_pstate(dut):
    """A budget pass and the P-state transitions it selects, from the unknown point."""
    bench = capping.Bench(dut)
    domains = [0, 1]
    requests = {0: 31, 1: 12}
    await capping.bring_up(bench, domains, requests, max_budget=0x2000)
    budget = capping.model_ticks(bench)
    await capping.settle(bench, domains)
    # the selection after reset raises from entry 0, so it clears the margin
    previous = {domain: 0 for domain in range(capping.DOMAINS)}
    entries = await capping.check_selection(bench, requests, budget, previous)
    LOG.info("entries selected %s", entries)
    bench.finish()


# The droop check is the top-level test itself, run unchanged on the netlist.
# Tests run in the order they appear here, so the import stays below the reset
# test, which must be the first to run from the unknown state.
from top_droop_tests import code_at_threshold  # noqa: E402,F401


# =============================================================================
# Voltage trimming
# =============================================================================

TRIM_CLUSTER   = 3
TRIM_ENTRY     = 20
TRIM_INTERVAL  = 256
TRIM_LIMIT     = 3
TRIM_WINDOW    = 1
TRIM_BACKOFF   = 2
TRIM_HOLDOFF   = 2

# A window restarts until its cluster is quiet again and skips the strobes of
# its two lag cycles, so a strobe this close to the event that restarted the
# window may or may not be counted.
RESTART_SLACK  = 5

# A step is decided at the strobe that ends its window and its request is on
# a free channel three cycles later.
REQUEST_DELAY  = 3

# longest wait for one counted window and the rail move after it
STEP_CYCLES    = TRIM_WINDOW * TRIM_INTERVAL + 3 * RESTART_SLACK + 64


class TrimGateBench(DroopBench):
    """Droop path checks plus the warning and busy cycles of the trimmed cluster from the model."""

    def __init__(self, env: TopEnv, cluster: int) -> None:
        self.cluster = cluster
        self.warned = False
        self.warning_edges: list[int] = []
        self.restarts: list[int] = []
        super().__init__(env, mode="")

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        first = MONITORS_PER_CLUSTER * self.cluster
        monitor = self.model.monitor
        flags = monitor.warning_flags[first:first + MONITORS_PER_CLUSTER]
        emergency = monitor.emergency_flags[first:first + MONITORS_PER_CLUSTER]
        warning = any(flags)
        if warning and not self.warned:
            self.warning_edges.append(u)
        self.warned = warning
        if warning or any(emergency) or self.model.response.busy[self.cluster]:
            self.restarts.append(u)


def rail_requests(env: TopEnv, cluster: int, since: int) -> list[tuple[int, int]]:
    return [(cycle, vid) for cycle, vid, _ in env.regulator.rails[cluster].requests if cycle > since]


def first_ack(env: TopEnv, cluster: int, after: int) -> int:
    """Cycle of the first acknowledge of the rail after the given cycle, or that cycle if none came."""
    return min((cycle for cycle, rail, _ in env.regulator.acks if rail == cluster and cycle > after), default=after)


def strobe_cycles(trace) -> list[int]:
    return [cycle for cycle, value in sorted(trace.values.items()) if value == 1]


def check_window(strobes, start: int, request: int, windows: int, label: str) -> list[str]:
    """The request follows the strobe that ends the given number of counted windows after start."""
    seen = [cycle for cycle in strobes if start < cycle <= request]
    early = sum(1 for cycle in seen if cycle <= start + RESTART_SLACK)
    if not seen:
        return [f"{label}: request in cycle {request} with no strobe since cycle {start}"]
    problems = []
    if not windows <= len(seen) <= windows + early:
        problems.append(f"{label}: request in cycle {request} after {len(seen)} strobes since cycle {start}, "
                        f"expected {windows} counted windows of {TRIM_WINDOW} strobes ({early} strobes too early "
                        f"to count)")
    if request - seen[-1] > REQUEST_DELAY:
        problems.append(f"{label}: request in cycle {request}, {request - seen[-1]} cycles after the strobe "
                        f"in cycle {seen[-1]}")
    return problems


async def wait_requests(env: TopEnv, cluster: int, since: int, count: int, limit: int) -> None:
    for _ in range(limit // 16):
        if len(rail_requests(env, cluster, since)) >= count:
            break
        await env.cycles(16)
        env.watchdog.kick()
    # the acknowledge of the last move and a little more
    await env.cycles(64)


@cocotb.test()
async def gate_trim_steps_and_backoff(dut):
    """Trim steps of one cluster to L, a back-off on a warning and the climb back after the hold-off.

    The rail requests, VTR_STATUS and the counts are checked against the
    trim rules of the model, and the skip ratios and throttles against the
    droop path model.
    """
    c = TRIM_CLUSTER
    env = TopEnv(dut, TopConfig(regulator=RegulatorConfig(cycles_per_step=1, settle_cycles=4),
                                watchdog_cycles=100_000))
    bench = TrimGateBench(env, c)
    strobes = env.trace("interval_strobe_o")
    await env.start()

    # operating point of the cluster, untrimmed
    await set_thresholds(env, [(WARNING_CODE, EMERGENCY_CODE)] * CLUSTERS)
    await write(env, "PWE_INTERVAL", TRIM_INTERVAL)
    for entry, row in enumerate(TABLES[c]):
        word0, word1 = row.words()
        await write(env, regmap.PMC_PSTATE_W0(c, entry), word0)
        await write(env, regmap.PMC_PSTATE_W1(c, entry), word1)
    await write(env, "PST_COMMIT", 1 << c)
    for _ in range(200):
        if await read(env, "PST_DONE") & (1 << c):
            break
        await env.cycles(20)
    else:
        raise AssertionError(f"commit of the table of cluster {c} not done")
    await write(env, "CTRL", regmap.PMC_CTRL_ENABLE)
    await settle_entries(env, {c: TRIM_ENTRY}, limit=20_000)
    vid_e = TABLES[c][TRIM_ENTRY].vid

    # codes of 255 lie above the upper target, so each counted window lowers the rail by one step
    await write(env, f"VTR_LIMIT[{c}]", TRIM_LIMIT)
    await write(env, f"VTR_TARGET[{c}]", vtr.target_word(LOWER_TARGET, UPPER_TARGET))
    await write(env, f"VTR_WINDOW[{c}]", vtr.window_word(TRIM_WINDOW, TRIM_BACKOFF, TRIM_HOLDOFF))
    enabled = await write(env, f"VTR_CTRL[{c}]", 1)
    await wait_requests(env, c, enabled, TRIM_LIMIT, (TRIM_LIMIT + 1) * STEP_CYCLES)
    await env.cycles(2 * STEP_CYCLES)

    problems = []
    climb = rail_requests(env, c, enabled)
    expected = [vtr.wanted_vid(vid_e, trim) for trim in range(1, TRIM_LIMIT + 1)]
    if [vid for _, vid in climb] != expected:
        problems.append(f"rail requests {[vid for _, vid in climb]} while trimming up to L {TRIM_LIMIT}, "
                        f"expected {expected}")
    start = enabled
    for step, (cycle, _) in enumerate(climb[:TRIM_LIMIT], start=1):
        problems += check_window(strobe_cycles(strobes), start, cycle, 1, f"step {step}")
        start = first_ack(env, c, cycle)
    status = await read(env, f"VTR_STATUS[{c}]")
    lowered = await read(env, f"VTR_LOWERED[{c}]")
    if status != vtr.status_word(TRIM_LIMIT, TRIM_LIMIT, TRIM_LIMIT):
        problems.append(f"VTR_STATUS 0x{status:08X} at L, expected 0x{vtr.status_word(TRIM_LIMIT, TRIM_LIMIT, TRIM_LIMIT):08X}")
    if lowered != TRIM_LIMIT:
        problems.append(f"VTR_LOWERED {lowered} at L, expected {TRIM_LIMIT}")
    LOG.info("trim steps: requests %s, VTR_STATUS 0x%08X, VTR_LOWERED %d", climb, status, lowered)

    # one cycle of a code at the warning threshold
    drive = env.cycle + 2
    bench.schedule(drive, {MONITORS_PER_CLUSTER * c + 5: WARNING_CODE})
    bench.schedule(drive + 1, {MONITORS_PER_CLUSTER * c + 5: 255})
    backed_trim = vtr.backoff_trim(vid_e, vtr.wanted_vid(vid_e, TRIM_LIMIT), TRIM_BACKOFF, base=TRIM_LIMIT)
    await wait_requests(env, c, drive, 1, 256)
    await bench.settle()
    status = await read(env, f"VTR_STATUS[{c}]")
    backoffs = await read(env, f"VTR_BACKOFFS[{c}]")
    backoff = rail_requests(env, c, drive)
    edges = [cycle for cycle in bench.warning_edges if cycle >= drive]
    LOG.info("back-off: warning edges %s, requests %s, VTR_STATUS 0x%08X, VTR_BACKOFFS %d",
             edges, backoff, status, backoffs)
    if len(edges) != 1:
        problems.append(f"warning edges {edges} of the model after one code at the threshold")
    if [vid for _, vid in backoff] != [vtr.wanted_vid(vid_e, backed_trim)]:
        problems.append(f"back-off requests {backoff}, expected VID {vtr.wanted_vid(vid_e, backed_trim)}")
    elif edges and backoff[0][0] - edges[0] > REQUEST_DELAY:
        problems.append(f"back-off request in cycle {backoff[0][0]}, {backoff[0][0] - edges[0]} cycles after "
                        f"the warning edge in cycle {edges[0]}, bound {REQUEST_DELAY}")
    if status != vtr.status_word(backed_trim, backed_trim, backed_trim):
        problems.append(f"VTR_STATUS 0x{status:08X} after the back-off, "
                        f"expected 0x{vtr.status_word(backed_trim, backed_trim, backed_trim):08X}")
    if backoffs != 1:
        problems.append(f"VTR_BACKOFFS {backoffs}, expected 1")

    # the hold-off lets H counted windows end before t may rise again
    since = env.cycle
    steps = TRIM_LIMIT - backed_trim
    await wait_requests(env, c, since, steps, (TRIM_HOLDOFF + steps + 2) * STEP_CYCLES)
    await env.cycles(STEP_CYCLES)
    climb = rail_requests(env, c, since)
    expected = [vtr.wanted_vid(vid_e, trim) for trim in range(backed_trim + 1, TRIM_LIMIT + 1)]
    if [vid for _, vid in climb] != expected:
        problems.append(f"rail requests {[vid for _, vid in climb]} after the back-off, expected {expected}")
    elif backoff:
        start = max([first_ack(env, c, backoff[0][0])] + bench.restarts[-1:])
        problems += check_window(strobe_cycles(strobes), start, climb[0][0], TRIM_HOLDOFF + 1,
                                 "first step after the back-off")
    status = await read(env, f"VTR_STATUS[{c}]")
    lowered = await read(env, f"VTR_LOWERED[{c}]")
    if status != vtr.status_word(TRIM_LIMIT, TRIM_LIMIT, TRIM_LIMIT):
        problems.append(f"VTR_STATUS 0x{status:08X} back at L, expected 0x{vtr.status_word(TRIM_LIMIT, TRIM_LIMIT, TRIM_LIMIT):08X}")
    if lowered != 2 * TRIM_LIMIT - backed_trim:
        problems.append(f"VTR_LOWERED {lowered}, expected {2 * TRIM_LIMIT - backed_trim}")
    LOG.info("after the hold-off: requests %s, VTR_STATUS 0x%08X, VTR_LOWERED %d", climb, status, lowered)

    await bench.settle()
    strobes.stop()
    env.finish()
    bench.finish()
    assert not problems, "\n".join(problems)
