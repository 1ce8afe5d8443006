# =============================================================================
# gate_tests.py : tests of the synthesized pmc_top netlist
# =============================================================================

from __future__ import annotations

import logging
from collections import defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import regmap
import top_capping_tests as capping
import top_estimator_tests as estimator
from env import RegulatorConfig, TopConfig, TopEnv, as_int
from env.clock_reset import RELEASE_EDGES
from env.margin import EMERGENCY_CODE, LOWER_TARGET, UPPER_TARGET, WARNING_CODE
from env.pins import LDO_CMP_IN_BAND
import pmc_model as model
from pmc_model import ldo, vtr
from pmc_model.droop import CLUSTERS, CORES, MONITORS_PER_CLUSTER
from pmc_model.ldo import BYPASS, CORES_PER_CLUSTER, LEGS_MAX, REGULATE
from top_droop_tests import DroopBench, read, set_thresholds, write
from top_ldo_tests import (INT_LDO_FAULT, LATENCY_BOUND, LDO_LOWER, LDO_UPPER, enable_ldo, field_of, members,
                           prepare, read_status, run, wait_regulating, wait_until)
from top_vtr_tests import INTERVAL, TABLES, WINDOW_K, enable_trim, settle_entries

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
    "ldo_legs_o":        (1 << 8 * CORES) - 1,
    "ldo_vref_o":        0,
    "sbx_tx_tvalid_o":   0,
    "sbx_rx_tready_o":   0,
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
    "ldo_cmp_i":       sum(LDO_CMP_IN_BAND << 4 * k for k in range(CORES)),
    "sbx_socket_i":    0,
    "sbx_count_i":     1,
    "sbx_rx_tvalid_i": 0,
    "sbx_rx_tdata_i":  0,
    "sbx_tx_tready_i": 1,
}


def unknown_outputs(dut) -> list[str]:
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


def off_reset_value(dut, where: str) -> list[str]:
    failures = []
    for name, expected in CONTROL_OUTPUTS.items():
        handle = getattr(dut, name)
        if handle.value.is_resolvable and int(handle.value) != expected:
            failures.append(f"{where}: {name} is {int(handle.value):#x}, expected {expected:#x}")
    return failures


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
        failures += off_reset_value(dut, f"reset cycle {cycle}")

    # rst_ni rises at a falling edge, so the first sample after it is cycle -1, still in reset
    dut.rst_ni.value = 1
    known = 0
    for index in range(CHECK_CYCLES):
        await FallingEdge(dut.clk_i)
        cycle = index - RELEASE_EDGES + 1
        unknown = unknown_outputs(dut)
        for name in unknown:
            failures.append(f"cycle {cycle} after release: {name} is {getattr(dut, name).value}")
        known += not unknown
        if cycle < 0:
            failures += off_reset_value(dut, f"cycle {cycle} after release")
        elif as_int(dut.sbx_rx_tready_o) == 0:
            failures.append(f"cycle {cycle} after release: sbx_rx_tready_o is 0, expected 1 from cycle 0")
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


# =============================================================================
# LDO control
# =============================================================================

LDO_CLUSTER    = 1
LDO_TRIM_LIMIT = 2
LDO_LOOP       = ldo.loop_word(coarse=4, ramp=8, floor=32, holdoff=0)
BAD_CODE       = 0b0101

# Comparator zones and their dwell in cycles. The walk falls by 32 legs per
# pass, so a regulating count reaches the floor within a few hundred cycles.
ZONE_WALK      = ((ldo.ABOVE, 8), (ldo.FAR_ABOVE, 10), (ldo.IN_BAND, 4), (ldo.BELOW, 4), (ldo.FAR_BELOW, 3))
ZONE_CYCLES    = 900
ZONE_MOVES     = 20


def zone_at(step: int) -> int:
    step %= sum(dwell for _, dwell in ZONE_WALK)
    for zone, dwell in ZONE_WALK:
        if step < dwell:
            return zone
        step -= dwell
    raise AssertionError("zone walk overrun")


class LdoGateBench(DroopBench):
    """pmc_ldo checked from the ports of the netlist against the LDO model.

    The netlist keeps no unit ports, so the model inputs that the top-level
    bench probes are rebuilt from the ports. R_low of a rail is 0 from reset
    and the VID of a request from the cycle after its acknowledge, which
    holds while no request lowers the rail. The windows come from the trim
    model with trimming at VTR_LIMIT 0, and a cluster is settled and free of
    ldo_hold_o from the cycle the test marks it idle. ldo_legs_o and
    ldo_vref_o must equal the model in every cycle, and every read of an LDO
    register and the LDO_FAULT bit of INT_STATUS must equal the model.
    """

    def __init__(self, env: TopEnv) -> None:
        self.ldo = ldo.LdoModel()
        self.trim = vtr.TrimDecisionModel()
        self.registers = model.RegisterModel()
        self.committed = [False] * CLUSTERS
        self.idle_from: list[int | None] = [None] * CLUSTERS
        self.rail_low = [0] * CLUSTERS
        self.acks_seen = 0
        self.requests_seen = [0] * CLUSTERS
        self.forced: dict[int, int] = {}
        self.forced_cmp: dict[int, int] = {}
        self.walk_start: int | None = None
        self.driven_codes: list[int] | None = None
        self.cmp_driven: dict[int, list[int]] = {}
        self.ports: dict[int, tuple] = {}
        self.accesses: dict[int, list] = defaultdict(list)
        self.changes: dict[int, list] = defaultdict(list)
        self.ldo_clears: dict[int, int] = defaultdict(int)
        self.vtr_clears: dict[int, int] = defaultdict(int)
        self.fault_clears: dict[int, int] = defaultdict(int)
        self.int_clears: dict[int, int] = defaultdict(int)
        self.ldo_seen = 0
        self.int_bit = False
        self.ldo_checks = 0
        self.ldo_mismatches = 0
        self.zone_pending: list[tuple[int, int, int]] = []
        self.zone_moves = {zone: 0 for zone in ldo.THERMOMETER}
        self.previous_emergency = [False] * CORES
        self.open_emergencies: list[tuple[int, int, bool]] = []
        self.emergency_latencies: list[tuple[int, int, bool]] = []
        super().__init__(env, stimulus=self._drive, mode="")
        if env.ldo is None:
            raise AssertionError("the netlist has no ldo_cmp_i port")

    # ---- stimulus -----------------------------------------------------------

    def _drive(self, t: int, codes: list[int]) -> bool:
        wanted = [0xFF] * len(codes)
        for monitor, code in self.forced.items():
            wanted[monitor] = code
        changed = wanted != codes
        codes[:] = wanted

        driven = [LDO_CMP_IN_BAND] * CORES
        if self.walk_start is not None and t >= self.walk_start:
            for k in members(LDO_CLUSTER):
                driven[k] = zone_at(t - self.walk_start + 5 * (k % CORES_PER_CLUSTER))
        for k, code in self.forced_cmp.items():
            driven[k] = code
        if driven != self.driven_codes:
            self.env.ldo.codes = list(driven)
            self.env.ldo.apply()
            self.driven_codes = driven
        self.cmp_driven[t] = driven
        return changed

    # ---- port side ----------------------------------------------------------

    def _collect_apb(self) -> None:
        dut = self.env.dut
        legs, vref = as_int(dut.ldo_legs_o), as_int(dut.ldo_vref_o)
        self.ports[self.env.cycle] = (legs, vref, as_int(dut.interval_strobe_o))
        history = self.env.apb.history
        while self.ldo_seen < len(history):
            done = history[self.ldo_seen]
            self.ldo_seen += 1
            # refusals of LDO_LIMIT depend on bypass_o in the setup cycle, and a read
            # returns the value of its first access cycle
            self.accesses[done.capture if done.write else done.sample].append(done)
        super()._collect_apb()

    def _access(self, done) -> None:
        reg = model.BY_OFFSET.get(done.address & ~0x3) if done.address >= 0 else None
        if reg is None:
            return
        name = reg.name
        if not done.write:
            if name.startswith("LDO_") or name == "INT_STATUS":
                self._check_read(name, done.rdata, done.error, self.registers.read(done.address))
            return
        self.registers.ldo_bypass = self.ldo.bypass()
        reason = self.registers.write_error(done.address, done.strobe, done.wdata)
        self.registers.write(done.address, done.wdata, done.strobe)
        if name.startswith("LDO_") and done.error != (reason is not None):
            self.fail(f"cycle {done.cycle}: write {name} = 0x{done.wdata:08X} PSLVERR {int(done.error)}, "
                      f"expected {int(reason is not None)} ({reason})")
        if done.error:
            return
        if name == "LDO_CLEAR":
            self.ldo_clears[done.cycle] |= done.wdata & 0xFF
        elif name == "VTR_CLEAR":
            self.vtr_clears[done.cycle] |= done.wdata & 0xFF
        elif name == "INT_STATUS":
            self.int_clears[done.cycle] |= done.wdata
        elif name.startswith("LDO_FAULT["):
            cluster = ldo.split_name(name)[1]
            self.fault_clears[done.cycle] |= (done.wdata & 0xFF) << (CORES_PER_CLUSTER * cluster)
        elif reg.access == model.RW and name.startswith(("LDO_", "VTR_")):
            self.changes[done.cycle + 1].append((name, done.wdata))

    def _check_read(self, name: str, rdata: int, error: bool, predicted) -> None:
        if name == "INT_STATUS":
            expected, seen = int(self.int_bit), rdata >> INT_LDO_FAULT & 1
        else:
            expected = self.ldo.read(name)
            expected = predicted.data if expected is None else expected
            seen = rdata
        self.reads_checked += 1
        if error != predicted.error or seen != expected:
            self._mismatch(f"read {name} 0x{rdata & 0xFFFF_FFFF:08X} PSLVERR {int(error)}, expected "
                           f"{'LDO_FAULT bit ' if name == 'INT_STATUS' else ''}0x{expected:08X} "
                           f"PSLVERR {int(predicted.error)}")

    # ---- model side ---------------------------------------------------------

    def _mismatch(self, text: str) -> None:
        self.ldo_mismatches += 1
        if self.ldo_mismatches <= 30:
            self.fail(text)

    def _rails(self, u: int) -> list[int]:
        """R_low of every cluster rail in cycle u, from the channel and the regulator's acknowledges."""
        regulator = self.env.regulator
        for c in range(CLUSTERS):
            requests = regulator.rails[c].requests
            for _, vid, _ in requests[self.requests_seen[c]:]:
                if vid < self.rail_low[c]:
                    self.fail(f"cycle {u}: rail {c} request for VID {vid} below R_low {self.rail_low[c]}, "
                              "which this bench does not model")
            self.requests_seen[c] = len(requests)
        while self.acks_seen < len(regulator.acks) and regulator.acks[self.acks_seen][0] < u:
            cycle, rail, tag = regulator.acks[self.acks_seen]
            self.acks_seen += 1
            newest = [request for request in regulator.rails[rail].requests if request[0] <= cycle][-1:]
            if rail < CLUSTERS and newest and newest[0][2] == tag:
                self.rail_low[rail] = newest[0][1]
        return list(self.rail_low)

    def reset_hook(self, u: int) -> None:
        self.ldo.reset()
        self.trim.reset()
        self.registers.reset()
        self.rail_low = [0] * CLUSTERS
        self.int_bit = False
        self.previous_emergency = [False] * CORES
        self.open_emergencies.clear()
        self.zone_pending.clear()
        for table in (self.cmp_driven, self.accesses, self.changes, self.ldo_clears, self.vtr_clears,
                      self.fault_clears, self.int_clears):
            table.pop(u, None)
        legs, vref, _ = self.ports.pop(u)
        # before the first reset edge the flops may still hold their random start values
        if u > self.env.config.reset_cycles // 2 and (legs != (1 << 8 * CORES) - 1 or vref != 0):
            self._mismatch(f"cycle {u}: in reset ldo_legs_o 0x{legs & (1 << 8 * CORES) - 1:0128X}, "
                           f"ldo_vref_o 0x{vref & (1 << 8 * CORES) - 1:0128X}, expected 255 and 0 on every core")

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        legs_word, vref_word, strobe = self.ports.pop(u)
        for name, data in self.changes.pop(u, []):
            (self.trim if name.startswith("VTR_") else self.ldo).set_register(name, data)
        for done in self.accesses.pop(u, []):
            self._access(done)

        monitor = self.model.monitor
        idle = [start is not None and u >= start for start in self.idle_from]
        seq = [vtr.SeqTrim(settled=idle[c] and self.trim.settings[c].enable) for c in range(CLUSTERS)]
        flags = (monitor.cluster_live, monitor.warning_flags, monitor.emergency_flags, self.model.response.busy, seq)
        self.trim.transfer_ok = self.ldo.transfer_ok()
        self.trim.evaluate(strobe == 1, *flags)
        emergency = [monitor.emergency_now_flags[2 * k] or monitor.emergency_now_flags[2 * k + 1]
                     for k in range(CORES)]
        inputs = ldo.LdoInputs(cmp=self.cmp_driven.pop(u), core_min=list(monitor.core_live),
                               warning=list(monitor.warning_flags), emergency_now=emergency,
                               windows=[ldo.Window(*window) for window in self.trim.windows],
                               vid_low=self._rails(u), hold=[not flag for flag in idle],
                               fault_clear=self.fault_clears.pop(u, 0), clear=self.ldo_clears.pop(u, 0))

        # outputs of the flops in this cycle
        if legs_word < 0 or vref_word < 0:
            self._mismatch(f"cycle {u}: ldo_legs_o or ldo_vref_o unknown")
            legs_word, vref_word = max(legs_word, 0), max(vref_word, 0)
        legs = [field_of(legs_word, k, 8) for k in range(CORES)]
        vrefs = [field_of(vref_word, k, 8) for k in range(CORES)]
        self.ldo_checks += 1
        for k in range(CORES):
            if legs[k] != self.ldo.cores[k].count or vrefs[k] != self.ldo.cores[k].vref:
                state = self.ldo.cores[k]
                self._mismatch(f"cycle {u}: core {k} ldo_legs_o {legs[k]} ldo_vref_o {vrefs[k]}, expected "
                               f"{state.count} and {state.vref} (mode {ldo.MODE_NAMES[state.mode]}, u {state.trim}, "
                               f"fault {int(state.fault)}, cmp {state.cmp:04b})")
        self._track(u, legs, emergency)

        steps = self.ldo.evaluate(inputs)
        coarse = self.ldo.clusters[LDO_CLUSTER].copy.coarse
        for k in members(LDO_CLUSTER):
            state, step = self.ldo.cores[k], steps[k]
            if state.mode == REGULATE and step.mode == REGULATE and state.cmp in ldo.THERMOMETER \
                    and step.count == state.count + ldo.count_step(state.cmp, coarse):
                self.zone_pending.append((k, state.cmp, step.count))
        event = self.ldo.fault_event
        self.ldo.step(inputs)
        self.trim.step(strobe == 1, *flags, self.vtr_clears.pop(u, 0))
        clear = self.int_clears.pop(u, 0)
        self.int_bit = (self.int_bit and not clear >> INT_LDO_FAULT & 1) or event

    def _track(self, u: int, legs: list[int], emergency: list[bool]) -> None:
        """Zone moves seen at the port, and the edges from each emergency to 255 legs."""
        for k, zone, count in self.zone_pending:
            self.zone_moves[zone] += int(legs[k] == count)
        self.zone_pending.clear()
        still = []
        for onset, k, regulating in self.open_emergencies:
            if legs[k] == LEGS_MAX or u - onset >= 8:
                self.emergency_latencies.append((k, u - onset + 1 if legs[k] == LEGS_MAX else -1, regulating))
            else:
                still.append((onset, k, regulating))
        self.open_emergencies = still
        for k in range(CORES):
            if emergency[k] and not self.previous_emergency[k]:
                state = self.ldo.cores[k]
                self.open_emergencies.append((u, k, state.mode != BYPASS and state.count < LEGS_MAX))
        self.previous_emergency = emergency

    def finish(self) -> None:
        LOG.info("LDO checks: %d cycles, %d reads, %d mismatches, zone moves %s, emergencies %s, model events %s",
                 self.ldo_checks, self.reads_checked, self.ldo_mismatches,
                 {f"{zone:04b}": moves for zone, moves in self.zone_moves.items()}, self.emergency_latencies,
                 self.ldo.events)
        if self.ldo_checks == 0:
            self.fail("the LDO checker saw no cycle")
        super().finish()


@cocotb.test()
async def gate_ldo_regulate(dut):
    """Cores of one cluster regulate, walk the comparator zones and meet an emergency and a bad code.

    Cluster 1 settles at entry 20 with trimming at VTR_LIMIT 0 and LDO
    control at L_ldo 2, H 0 and the reset loop settings. Every core rises to
    regulation, and the comparator codes then walk the five zones on every
    core. An emergency code on one monitor of a regulating core must put its
    count at 255 within two edges, and a non-thermometer code on another core
    must set its fault and INT_STATUS.LDO_FAULT, both cleared by W1C. Every
    cycle and every read is checked against the LDO model.
    """
    c = LDO_CLUSTER
    cores = list(members(c))
    env = TopEnv(dut, TopConfig(regulator=RegulatorConfig(cycles_per_step=1, settle_cycles=4),
                                watchdog_cycles=100_000))
    bench = LdoGateBench(env)
    await env.start()

    # settled cluster, trimming on with the rail held, first window ended
    await prepare(env, bench, [c])
    bench.idle_from[c] = env.cycle + 1
    # trimming starts just after a strobe, so both readings of its first cycle count the same strobes
    await wait_until(env, lambda: as_int(dut.interval_strobe_o) == 1, 2 * INTERVAL, "an interval strobe", step=1)
    await enable_trim(env, [c], limit=0, lower=0, upper=255, window=WINDOW_K, holdoff=0)
    await run(env, INTERVAL + 16)

    # regulation at u = 1 and 2, then the zone walk
    await enable_ldo(env, [c], limit=LDO_TRIM_LIMIT, lower=LDO_LOWER, upper=LDO_UPPER, loop=LDO_LOOP)
    await wait_regulating(env, bench, cores, limit=4 * INTERVAL)
    bench.walk_start = env.cycle + 1
    await run(env, ZONE_CYCLES)
    bench.walk_start = None
    await env.cycles(8)
    await bench.settle()
    problems = []
    trims = [bench.ldo.cores[k].trim for k in cores]
    counts = [bench.ldo.cores[k].count for k in cores]
    LOG.info("zone walk: u %s, counts %s, references %s", trims, counts, [bench.ldo.cores[k].vref for k in cores])
    if trims != [LDO_TRIM_LIMIT] * len(cores):
        problems.append(f"u {trims} after the zone walk, expected L_ldo {LDO_TRIM_LIMIT} on every core")
    few = {f"{zone:04b}": moves for zone, moves in bench.zone_moves.items() if moves < ZONE_MOVES}
    if few:
        problems.append(f"zones with fewer than {ZONE_MOVES} count moves in regulation: {few}")
    await read_status(env, [c])

    # emergency on a regulating core below 255 legs
    target = cores[2]
    if not bench.ldo.cores[target].count < LEGS_MAX:
        problems.append(f"core {target} at {bench.ldo.cores[target].count} legs before the emergency")
    # an APB call returns after a falling edge, so the codes are set just after a rising edge
    await env.cycles(1)
    bench.forced[2 * target] = EMERGENCY_CODE - 10
    await env.cycles(2)
    bench.forced.clear()
    await env.cycles(16)
    await bench.settle()
    met = [entry for entry in bench.emergency_latencies if entry[0] == target and entry[2]]
    LOG.info("emergency: %s", met)
    if not met:
        problems.append(f"no emergency met core {target} in regulation")
    elif not 0 < met[0][1] <= LATENCY_BOUND:
        problems.append(f"core {target} reached 255 legs after {met[0][1]} edges, bound {LATENCY_BOUND}")
    backoffs = await read(env, f"LDO_BACKOFFS[{c}]")
    if backoffs < 1:
        problems.append(f"LDO_BACKOFFS {backoffs} after an emergency in regulation")

    # non-thermometer code on a regulating core
    faulty = cores[5]
    if bench.ldo.cores[faulty].mode != REGULATE:
        problems.append(f"core {faulty} not in regulation before the bad code")
    await env.cycles(1)
    bench.forced_cmp[faulty] = BAD_CODE
    await env.cycles(1)
    del bench.forced_cmp[faulty]
    await env.cycles(LEGS_MAX // 8 + 16)
    status = await read(env, f"LDO_CORE[{faulty}]")
    faults = await read(env, f"LDO_FAULT[{c}]")
    interrupt = await read(env, "INT_STATUS")
    LOG.info("bad code: LDO_CORE 0x%08X, LDO_FAULT 0x%02X, INT_STATUS 0x%08X", status, faults, interrupt)
    mode = (status >> regmap.PMC_LDO_CORE_MODE_LSB) & 3
    if not status & regmap.PMC_LDO_CORE_FAULT or mode != BYPASS or not faults >> 5 & 1 \
            or not interrupt & regmap.PMC_INT_LDO_FAULT:
        problems.append(f"after the bad code LDO_CORE 0x{status:08X} LDO_FAULT 0x{faults:02X} "
                        f"INT_STATUS 0x{interrupt:08X}")
    await write(env, f"LDO_FAULT[{c}]", 1 << 5)
    await write(env, "INT_STATUS", regmap.PMC_INT_LDO_FAULT)
    faults = await read(env, f"LDO_FAULT[{c}]")
    interrupt = await read(env, "INT_STATUS")
    if faults or interrupt & regmap.PMC_INT_LDO_FAULT:
        problems.append(f"after the clears LDO_FAULT 0x{faults:02X} INT_STATUS 0x{interrupt:08X}")

    lowered = await read(env, f"LDO_LOWERED[{c}]")
    if lowered < LDO_TRIM_LIMIT * len(cores):
        problems.append(f"LDO_LOWERED {lowered}, expected at least {LDO_TRIM_LIMIT * len(cores)}")
    await read_status(env, [c])
    await bench.settle()
    env.finish()
    for problem in problems:
        bench.fail(problem)
    bench.finish()
