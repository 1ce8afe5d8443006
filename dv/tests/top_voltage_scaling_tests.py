# =============================================================================
# top_voltage_scaling_tests.py : per-interval V squared rule at pmc_top
# =============================================================================

from __future__ import annotations

import logging
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import RegulatorConfig, as_int  # noqa: E402
from pmc_model import estimator_float  # noqa: E402
from pmc_model.estimator import (  # noqa: E402
    NUM_DOMAINS, POWER_MAX, VID_UNKNOWN, VINV_UNKNOWN, VSQ_UNKNOWN, OperatingPoint, domain_result, interval_mean,
    leakage_power, quotient)
from pmc_model.sequencer import Row, volts  # noqa: E402
from top_estimator_tests import (  # noqa: E402
    PSTATE_ENTRIES, SMALLEST_DYNAMIC, TARGET_PERCENT, AccuracyMeter, Harness, OperatingPointTracker,
    accuracy_setup, commit_tables, directed_traffic, interval_current, pstate_row, pstate_rows, random_plan,
    settle_domains, strobe)

R = regmap
LOG = logging.getLogger("cocotb.vscale")

INTERVAL_LENGTH = 4096

# handshakes are kept this far from a boundary, so each move falls in the interval it is meant for
PORT_MARGIN     = 16

NOMINAL_STEP    = 0x40
BUDGET_WEIGHT   = 0x1C71
BUDGET_CAP      = 0xFA00

# LIM_CURRENT_NOW follows the publication by 12 cycles (e+12)
CURRENT_DELAY   = 12

# leakage over VID: point 0 at VID 0, points every 32 VIDs, temperature point 0
LEAK_AXIS       = 5 << 24


# =============================================================================
# P-state table
# =============================================================================


def scaling_table(entry0_vsq: int | None = None, entry0_vinv: int | None = None) -> list[Row]:
    """0.45 V at entry 0 to 1.2 V at entry 31, nominal power 0.5 W per entry."""
    rows = []
    for entry in range(PSTATE_ENTRIES):
        vid, divider, vsq, vinv = pstate_row(entry)
        rows.append(Row(vid, divider, NOMINAL_STEP * (entry + 1), vsq, vinv))
    if entry0_vsq is not None:
        first = rows[0]
        rows[0] = Row(first.vid, first.divider, first.nominal, entry0_vsq, entry0_vinv)
    return rows


async def program_pstates(harness: Harness, rows: list[Row]) -> None:
    for domain in range(NUM_DOMAINS):
        for entry, row in enumerate(rows):
            await harness.write(R.PMC_PSTATE_W0(domain, entry), row.vid | row.divider << 8 | row.nominal << 16)
            await harness.write(R.PMC_PSTATE_W1(domain, entry), row.vsq | row.vinv << 16)
        harness.env.watchdog.kick()


async def commit_pstates(harness: Harness) -> int:
    """Commit every domain; return the completion cycle of the commit write."""
    completion = await harness.write(R.PMC_GLB_PST_COMMIT, (1 << NUM_DOMAINS) - 1)
    for _ in range(2000):
        done = await harness.read(R.PMC_GLB_PST_DONE)
        if done.rdata & 0x1FF == 0x1FF:
            return harness.model_cycle(completion)
        await harness.env.cycles(20)
    raise AssertionError("P-state commits not done")


async def program_budget(harness: Harness) -> None:
    """Equal weights and no floors; the 500 W budget covers every requested entry."""
    for domain in range(NUM_DOMAINS):
        await harness.write(R.PMC_BUD_WEIGHT(domain), BUDGET_WEIGHT)
        await harness.write(R.PMC_BUD_CAP(domain), BUDGET_CAP)
        await harness.write(R.PMC_BUD_FLOOR(domain), 0)
    await harness.write(R.PMC_GLB_TBL_COMMIT, R.PMC_TBL_BUDGET)
    for _ in range(3 * INTERVAL_LENGTH // 16):
        done = await harness.read(R.PMC_GLB_TBL_DONE)
        if done.rdata & R.PMC_TBL_BUDGET:
            return
        await harness.env.cycles(10)
    raise AssertionError("budget commit not done")


async def wait_settled(harness: Harness, rows: list[Row], entries: list[int], limit: int = 400_000) -> None:
    """Request entries and poll SEQ_STATE until every domain is idle on its entry."""
    for domain, entry in enumerate(entries):
        await harness.write(R.PMC_SEQ_REQUEST(domain), entry)
    start = harness.now
    while harness.now - start < limit:
        await harness.env.cycles(64)
        settled = True
        for domain, entry in enumerate(entries):
            value = (await harness.read(R.PMC_SEQ_STATE(domain))).rdata
            vid = rows[entry].vid
            if not (value & R.PMC_SEQ_STATE_KNOWN and not value & R.PMC_SEQ_STATE_BUSY
                    and value & 0x1F == entry and (value >> 16) & 0xFF == vid and (value >> 24) & 0xFF == vid):
                settled = False
                break
        harness.env.watchdog.kick()
        if settled:
            return
    raise AssertionError(f"domains did not settle on entries {entries} within {limit} cycles")


# =============================================================================
# Rule for one interval
# =============================================================================


def rule_values(boundary: int, length: int, initial: OperatingPoint,
                changes: list[tuple[int, OperatingPoint]]) -> tuple[int, int, int]:
    """VSQ, VID and 1/V of the interval ending at boundary, from the point in force in each cycle."""
    first = boundary - length + 1
    points = [(first, initial)] + [(max(cycle, first), point) for cycle, point in sorted(changes, key=lambda c: c[0])
                                   if cycle <= boundary]
    sums = [0, 0, 0]
    for index, (start, point) in enumerate(points):
        end = points[index + 1][0] if index + 1 < len(points) else boundary + 1
        for position, value in enumerate(point.charged()):
            sums[position] += (end - start) * value
    factor = quotient(length)
    return tuple(interval_mean(total, factor) for total in sums)


def settled(row: Row) -> OperatingPoint:
    return OperatingPoint.settled(row.vsq, row.vid, row.vinv)


def moving(first: Row, second: Row) -> OperatingPoint:
    low, high = sorted((first, second), key=lambda row: row.vid)
    return OperatingPoint(True, low.vid, low.vsq, low.vinv, high.vid, high.vsq, high.vinv)


# =============================================================================
# Published power of one domain
# =============================================================================


@dataclass
class Published:
    interval: int
    power: int
    inputs: object
    reference: float

    @property
    def watts(self) -> float:
        return self.power * estimator_float.ENERGY_LSB


class Scenario:
    """Harness, tracker, traffic and meter shared by the cases."""

    def __init__(self, harness: Harness, tracker: OperatingPointTracker, name: str) -> None:
        self.harness = harness
        self.tracker = tracker
        self.meter = AccuracyMeter(harness, name)
        self.name = name
        self.published: dict[int, Published] = {}
        self.worst = 0.0
        self.currents: dict[int, int] = {}

    def exact(self, inputs, domain: int | None = None) -> bool:
        """Every queue cycle of the domain, or of every domain, is known over the interval."""
        domains = range(NUM_DOMAINS) if domain is None else [domain]
        return all(self.tracker.exact(d, inputs) for d in domains)

    async def measure(self, domain: int) -> Published:
        """Read and compare all nine powers; keep the named domain's."""
        harness = self.harness
        words = []
        for index in range(NUM_DOMAINS):
            low = await harness.read(R.PMC_PWE_POWER_LO(index))
            high = await harness.read(R.PMC_PWE_POWER_HI(index))
            words.append((index, low, high))
        harness.advance()
        kept = None
        for index, low, high in words:
            first = self.meter.pass_at(harness.read_cycle(low))
            second = self.meter.pass_at(harness.read_cycle(high))
            if first is None or first is not second:
                if index == domain:
                    raise AssertionError(f"domain {domain} power read across a publication")
                continue
            seen = high.rdata << 32 | low.rdata
            reference = float(estimator_float.domain_power(first)[index])
            if index == domain:
                kept = Published(first.interval, seen, first, reference)
                self.published[first.interval] = kept
            if not self.exact(first, index):
                harness.stats["powers not compared (request queued behind another)"] += 1
                continue
            expected = first.results[index].power
            if seen != expected:
                harness.fail(f"interval {first.interval}: domain {index} power 0x{seen:013X}, "
                             f"expected 0x{expected:013X}")
            if reference >= SMALLEST_DYNAMIC * estimator_float.ENERGY_LSB and seen != POWER_MAX:
                error = abs(seen * estimator_float.ENERGY_LSB - reference) / reference
                if 100 * error >= TARGET_PERCENT:
                    harness.fail(f"interval {first.interval}: domain {index} {100 * error:.4f} % from float64")
                self.worst = max(self.worst, error)
            harness.stats["domain powers compared"] += 1
        await self.check_current()
        harness.env.watchdog.kick()
        return kept

    async def check_current(self) -> None:
        """LIM_CURRENT_NOW from the published powers and the interval's 1/V values."""
        harness = self.harness
        completion = await harness.read(R.PMC_LIM_CURRENT_NOW)
        harness.advance()
        sample = harness.read_cycle(completion)
        inputs = self.meter.pass_at(sample - CURRENT_DELAY)
        if inputs is None or inputs is not self.meter.pass_at(sample) or not self.exact(inputs):
            return
        expected = interval_current(inputs)
        self.currents[inputs.interval] = completion.rdata & 0xFFFF
        if completion.rdata & 0xFFFF != expected:
            harness.fail(f"interval {inputs.interval}: LIM_CURRENT_NOW 0x{completion.rdata:04X}, "
                         f"expected 0x{expected:04X} from 1/V {inputs.slot.vinv}")
        harness.stats["currents compared"] += 1

    def check(self, domain: int, interval: int, expected: tuple[int, int, int], label: str) -> Published:
        """Slot values, bit-exact power and float64 error of one interval."""
        harness = self.harness
        record = self.published.get(interval)
        if record is None:
            harness.fail(f"{label}: no power read for interval {interval}")
            return None
        if not self.exact(record.inputs, domain):
            harness.fail(f"{label}: interval {interval} has a request whose queue cycle is not known at the "
                         f"ports, so it cannot be checked")
        slot = record.inputs.slot
        values = (slot.vsq[domain], slot.vid[domain], slot.vinv[domain])
        if values != expected:
            harness.fail(f"{label}: model slot of interval {interval} holds VSQ, VID, 1/V {values}, "
                         f"the rule gives {expected}")
        expected_power = record.inputs.results[domain].power
        if record.power != expected_power:
            harness.fail(f"{label}: interval {interval} domain {domain} power 0x{record.power:013X}, "
                         f"model 0x{expected_power:013X}")
        if record.reference > 0:
            error = abs(record.watts - record.reference) / record.reference
            if 100 * error >= TARGET_PERCENT:
                harness.fail(f"{label}: interval {interval} power {record.watts:.6f} W is {100 * error:.4f} % "
                             f"from the float model {record.reference:.6f} W")
        return record

    def power_with(self, record: Published, domain: int, values: tuple[int, int, int]) -> int:
        """Bit-exact power of the same interval had it been scaled with other values."""
        inputs = record.inputs
        vsq, vid, _ = values
        dynamic_sum = inputs.results[domain].dynamic_sum
        leak = leakage_power(inputs.table, inputs.temperature[domain], vid, inputs.axis, inputs.scale[domain])
        return domain_result(dynamic_sum, vsq, inputs.slot.length, inputs.slot.recip, leak).power

    def boundary_of(self, interval: int, after: int) -> int:
        """Boundary cycle of the given interval number, the first one after a cycle."""
        for cycle, number in self.harness.model.boundaries:
            if cycle > after and number == interval:
                return cycle
        raise AssertionError(f"no boundary of interval {interval} after cycle {after}")


async def scaling_setup(dut, seed: int, rows: list[Row], name: str) -> Scenario:
    harness = await accuracy_setup(dut, seed)
    tracker = OperatingPointTracker(harness, {domain: rows for domain in range(NUM_DOMAINS)})
    await harness.configure(R.PMC_PWE_INTERVAL, INTERVAL_LENGTH)
    await harness.configure(R.PMC_PWE_LEAK_AXIS, LEAK_AXIS)
    await program_budget(harness)
    await program_pstates(harness, rows)
    cocotb.start_soon(directed_traffic(harness, random_plan(harness.random)))
    return Scenario(harness, tracker, name)


def point_of(row: Row) -> tuple[int, int, int]:
    return row.vsq, row.vid, row.vinv


# =============================================================================
# Voltage move inside one interval
# =============================================================================


async def voltage_move(dut, seed: int, domain: int, start_entry: int, target_entry: int, name: str) -> None:
    """Domain settled on start_entry for n-1 and n, moved to target_entry inside n+1."""
    rows = scaling_table()
    scenario = await scaling_setup(dut, seed, rows, name)
    harness, tracker = scenario.harness, scenario.tracker
    await commit_pstates(harness)
    await wait_settled(harness, rows, [start_entry] * NUM_DOMAINS)

    # n-1 and n run settled; the request goes in right after the boundary that ends n
    await strobe(harness)
    settled_from = harness.now
    n = (as_int(dut.interval_number_o) + 2) % 256
    await strobe(harness)
    await strobe(harness)
    if as_int(dut.interval_number_o) != n:
        raise AssertionError(f"interval {as_int(dut.interval_number_o)} ended, {n} expected")
    request = await harness.write(R.PMC_SEQ_REQUEST(domain), target_entry)
    requested_at = harness.model_cycle(request)

    for offset in range(4):
        if offset:
            await strobe(harness)
        await harness.env.cycles(45)
        await scenario.measure(domain)

    # port timing: the whole handshake inside n+1, the domain quiet in n-1, n and n+2
    harness.advance()
    end_n = scenario.boundary_of(n, settled_from)
    end_n1 = scenario.boundary_of((n + 1) % 256, end_n)
    end_n2 = scenario.boundary_of((n + 2) % 256, end_n1)
    start_n_minus_1 = end_n - 2 * INTERVAL_LENGTH
    events = [e for e in tracker.domain_events(domain) if e.kind != "vr_ack_dropped"]
    inside = [e for e in events if end_n < e.cycle <= end_n1]
    quiet = [e for e in events if start_n_minus_1 < e.cycle <= end_n or end_n1 < e.cycle <= end_n2]
    kinds = {e.kind for e in inside}
    target, start = rows[target_entry], rows[start_entry]
    if quiet:
        harness.fail(f"domain {domain} handshakes outside interval n+1: {quiet}")
    if not {"vr_request", "vr_accept", "vr_ack", "div_request", "div_ack"} <= kinds:
        harness.fail(f"domain {domain} handshake incomplete inside n+1, seen {sorted(kinds)}")
    if any(e.cycle > end_n1 - PORT_MARGIN for e in inside):
        harness.fail(f"domain {domain} handshake ends within {PORT_MARGIN} cycles of the boundary {end_n1}")
    if [e.value for e in inside if e.kind == "vr_accept"] != [target.vid]:
        harness.fail(f"domain {domain} rail requests {[e.value for e in inside if e.kind == 'vr_accept']}, "
                     f"expected one for VID {target.vid}")
    if [e.value for e in inside if e.kind == "div_ack"][-1:] != [target.divider]:
        harness.fail(f"domain {domain} divider did not end at {target.divider}")
    order = [e.kind for e in inside if e.kind in ("vr_ack", "div_request")]
    lowering = target.vid < start.vid
    if order and order[0] != ("div_request" if lowering else "vr_ack"):
        harness.fail(f"domain {domain} handshake order {order}")

    # rule: each cycle charges the midpoint of the range, from the queue cycle to the acknowledge
    queued = [e.cycle - 1 for e in inside if e.kind == "vr_request"]
    acked = [e.cycle for e in inside if e.kind == "vr_ack"]
    move = rule_values(end_n1, INTERVAL_LENGTH, settled(start),
                       [(queued[0], moving(start, target)), (acked[-1] + 1, settled(target))]
                       ) if queued and acked else (-1, -1, -1)
    expected = {
        (n - 1) % 256: point_of(start),
        n: point_of(start),
        (n + 1) % 256: move,
        (n + 2) % 256: point_of(target),
    }
    records = {}
    for interval, values in expected.items():
        records[interval] = scenario.check(domain, interval, values, name)
    missing = [i for i in expected if i not in scenario.currents]
    if missing:
        harness.fail(f"{name}: LIM_CURRENT_NOW not compared for intervals {missing}")
    # the failure under review: an interval scaled by the voltage in force at its pass
    late_scaled = {}
    for interval in (n, (n + 1) % 256):
        record = records[interval]
        # 1/V does not enter power; the current check covers it
        if record is None or expected[interval][:2] == point_of(target)[:2]:
            continue
        late_scaled[interval] = scenario.power_with(record, domain, point_of(target))
        if late_scaled[interval] == record.power:
            harness.fail(f"{name}: interval {interval} power equals its value at the later VID "
                         f"{target.vid}, so the check cannot tell them apart")
    ratio = 0.0
    if records[n] is not None:
        result = records[n].inputs.results[domain]
        slot = records[n].inputs.slot
        wrong_dynamic = domain_result(result.dynamic_sum, target.vsq, slot.length, slot.recip, 0).power
        ratio = result.dynamic_power / wrong_dynamic if wrong_dynamic else float("inf")

    harness.advance()
    handshake = f"{inside[0].cycle - end_n}..{inside[-1].cycle - end_n}" if inside else "none"
    powers = ", ".join(f"{scenario.published[i].watts:.4f}" if i in scenario.published else "-"
                       for i in expected)
    vsqs = ", ".join(str(v[0]) for v in expected.values())
    vinvs = ", ".join(str(v[2]) for v in expected.values())
    currents = ", ".join(f"{scenario.currents[i] / 64:.2f}" if i in scenario.currents else "-" for i in expected)
    wrong = ", ".join(f"{i} {p * estimator_float.ENERGY_LSB:.4f} W" for i, p in late_scaled.items())
    line = (f"{name}: domain {domain} VID {start.vid} -> {target.vid} in interval n+1 = {(n + 1) % 256} "
            f"(request at {requested_at - end_n}, handshake cycles {handshake} of {INTERVAL_LENGTH}); "
            f"VSQ n-1..n+2 {vsqs}; power {powers} W; 1/V {vinvs}, current {currents} A; "
            f"at the later voltage intervals would read {wrong} (dynamic ratio {ratio:.3f}); "
            f"worst float64 error {100 * scenario.worst:.2e} %; {len(harness.failures)} mismatches")
    print(line)
    LOG.info(line)
    harness.finish()


@cocotb.test()
async def vscale_lower_inside_interval(dut):
    """1.2 V through n, 0.45 V requested and acknowledged inside n+1."""
    await voltage_move(dut, seed=41, domain=3, start_entry=PSTATE_ENTRIES - 1, target_entry=0,
                       name="vscale_lower_inside_interval")


@cocotb.test()
async def vscale_raise_inside_interval(dut):
    """0.45 V through n, 1.2 V requested and acknowledged inside n+1."""
    await voltage_move(dut, seed=43, domain=5, start_entry=0, target_entry=PSTATE_ENTRIES - 1,
                       name="vscale_raise_inside_interval")


# =============================================================================
# Unknown operating point after reset
# =============================================================================

# Entry 0 carries V squared and 1/V above the reset constants, so every cycle
# charged at the wrong one of the two shows in the interval it becomes known in.
ODD_VSQ  = 0xFFFF
ODD_VINV = 0xFFFF


@cocotb.test()
async def vscale_unknown_point_after_reset(dut):
    """Unknown constants until the point is known, including the interval it becomes known in."""
    name = "vscale_unknown_point_after_reset"
    domain = 6
    rows = scaling_table(ODD_VSQ, ODD_VINV)
    scenario = await scaling_setup(dut, 47, rows, name)
    harness, tracker = scenario.harness, scenario.tracker

    # N and the coefficients in force, then two intervals with no table
    await strobe(harness)
    await strobe(harness)
    for _ in range(2):
        await strobe(harness)
        await harness.env.cycles(45)
        await scenario.measure(domain)

    # commit right after a boundary; SEQ_REQUEST stays 0, so every domain goes to entry 0
    await strobe(harness)
    committed_at = await commit_pstates(harness)
    await harness.env.cycles(max(0, 45 - (harness.now - committed_at)))
    await scenario.measure(domain)
    for _ in range(6):
        await strobe(harness)
        await harness.env.cycles(45)
        await scenario.measure(domain)
    harness.advance()

    unknown = (VSQ_UNKNOWN, VID_UNKNOWN, VINV_UNKNOWN)
    known = point_of(rows[0])
    acks = tracker.domain_events(domain, ("vr_ack",))
    first_events = tracker.domain_events(domain)
    if not acks or not first_events:
        harness.fail(f"domain {domain} made no transition after the commit")
        harness.finish()
        return
    known_at = acks[0].cycle
    boundaries = harness.model.boundaries
    ended = [(cycle, number) for cycle, number in boundaries if cycle >= known_at]
    if not ended or ended[0][0] - known_at < PORT_MARGIN:
        harness.fail(f"domain {domain} acknowledge at {known_at} too close to the boundary {ended[:1]}")
    becoming = ended[0][1] if ended else None

    # the range collapses in the cycle after the acknowledge and the point is known one cycle later
    mixed = rule_values(ended[0][0], INTERVAL_LENGTH, OperatingPoint(),
                        [(known_at + 2, settled(rows[0]))]) if ended else unknown
    checked = []
    for interval in sorted(scenario.published, key=lambda i: scenario.published[i].inputs.boundary):
        record = scenario.published[interval]
        if interval == becoming:
            values, label = mixed, "becoming known"
        elif becoming is not None and 0 < (interval - becoming) % 256 < 128:
            values, label = known, "known"
        else:
            values, label = unknown, "unknown"
        scenario.check(domain, interval, values, f"{name} ({label})")
        checked.append((interval, label, record.watts))
    if becoming not in scenario.published:
        harness.fail(f"interval {becoming}, in which the point became known, was not read")
    else:
        record = scenario.published[becoming]
        for other in (known, unknown):
            if scenario.power_with(record, domain, other) == record.power:
                harness.fail(f"interval {becoming}: power equals the value at {other} for the whole interval")
    after = [label for _, label, _ in checked if label == "known"]
    if len(after) < 2:
        harness.fail(f"only {len(after)} known intervals read after the point became known")

    first_request = first_events[0].cycle
    line = (f"{name}: domain {domain} first request at cycle {first_request}, known after the "
            f"acknowledge at {known_at} inside interval {becoming}; "
            + "; ".join(f"interval {i} {label} {watts:.4f} W" for i, label, watts in checked)
            + f"; worst float64 error {100 * scenario.worst:.2e} %; {len(harness.failures)} mismatches")
    print(line)
    LOG.info(line)
    harness.finish()


# =============================================================================
# Voltage raise under a current limit
# =============================================================================

RAISE_DOMAIN      = 2
RAISE_START       = 16
RAISE_TARGET      = 31
RAISE_RAMP        = 4              # regulator cycles per VID step, so the ramp crosses a boundary
RAISE_COEFFICIENT = 3000
RAISE_DELTA       = 2500
RAISE_INTERVALS   = 10
GOLDEN_RATIO      = (1 + 5 ** 0.5) / 2
CURRENT_MARGIN    = 200            # limit above the settled current, 1/200 of it
STATUS_DELAY      = 70             # LIM_STATUS and LIM_BUDGET hold the tick result from b+59


def raise_current(dynamic_sum: int, length: int, vsq: int, vinv: int) -> int:
    """LIM_CURRENT_NOW with only the raising domain drawing power, no leakage table."""
    power = domain_result(dynamic_sum, vsq, length, 819_200_000_000 // length, 0).power
    return min(((power >> 24) * vinv) >> 24, 0xFFFF)


async def constant_traffic(harness: Harness, cluster: int) -> None:
    """The same record from every core of one cluster each interval, so its energy never changes."""
    deltas = [RAISE_DELTA] + [0] * 15
    while True:
        await strobe(harness)
        number = as_int(harness.dut.interval_number_o)
        for core in range(8 * cluster, 8 * cluster + 8):
            harness.env.telemetry.send_nowait(core, number, deltas)


@cocotb.test()
async def vscale_raise_under_current_limit(dut):
    """A voltage raise with the current limit just above the current at the raised point never cuts the budget."""
    name = "vscale_raise_under_current_limit"
    domain = RAISE_DOMAIN
    harness = Harness(dut, 59, 0.0, regulator=RegulatorConfig(cycles_per_step=RAISE_RAMP))
    await harness.start()
    # nominal powers of zero, so every grant selects the requested entry
    rows = pstate_rows()
    tracker = OperatingPointTracker(harness, {domain: rows})
    scenario = Scenario(harness, tracker, name)
    start, target = rows[RAISE_START], rows[RAISE_TARGET]

    # The mean V squared times the mean 1/V of a partly raised interval stays below
    # the raised point's product only while the voltage ratio is below the golden ratio.
    ratio = volts(target.vid) / volts(start.vid)
    if ratio >= GOLDEN_RATIO:
        raise AssertionError(f"raise ratio {ratio:.3f} would let a settled-rule estimate exceed the final current")

    # one cluster drawing constant power, no leakage, the other domains idle
    for address in range(128 * domain, 128 * (domain + 1)):
        await harness.write_coefficient(address, RAISE_COEFFICIENT if address % 16 == 0 else 0)
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await harness.commit_coefficients([domain])
    await commit_tables(harness, {domain: rows})
    await harness.write(R.PMC_SEQ_REQUEST(domain), RAISE_START)
    cocotb.start_soon(constant_traffic(harness, domain))
    await settle_domains(harness, {domain: RAISE_START}, rows)

    # settled current at both points from the model's interval energy
    for _ in range(3):
        await strobe(harness)
    await harness.env.cycles(45)
    settled = await scenario.measure(domain)
    dynamic_sum = settled.inputs.results[domain].dynamic_sum
    length = settled.inputs.slot.length
    before = raise_current(dynamic_sum, length, start.vsq, start.vinv)
    after = raise_current(dynamic_sum, length, target.vsq, target.vinv)
    limit = after + max(1, after // CURRENT_MARGIN)
    mixed = raise_current(dynamic_sum, length, target.vsq, start.vinv)
    if dynamic_sum == 0 or not before < after < limit < mixed:
        raise AssertionError(f"currents {before}, {after}, limit {limit}, old-rule interval {mixed}: "
                             f"the raise cannot tell the two rules apart")
    await harness.write(R.PMC_LIM_CURRENT, limit)
    for _ in range(2):
        await strobe(harness)
    baseline = None

    # raise and follow every tick
    raised = False
    readings = []
    for index in range(RAISE_INTERVALS):
        await strobe(harness)
        if not raised:
            await harness.write(R.PMC_SEQ_REQUEST(domain), RAISE_TARGET)
            raised = True
        await harness.env.cycles(45 - 2)
        published = await scenario.measure(domain)
        await harness.env.clock_reset.to_cycle(harness.cycle0 + harness.model.boundaries[-1][0] + STATUS_DELAY)
        status = (await harness.read(R.PMC_LIM_STATUS)).rdata
        budget = (await harness.read(R.PMC_LIM_BUDGET)).rdata
        reason = status & 7
        baseline = budget if baseline is None else baseline
        harness.advance()
        inputs = published.inputs if published is not None else None
        expected = interval_current(inputs) if inputs is not None else None
        kind = tracker.kind(domain, inputs) if inputs is not None else "-"
        readings.append((published.interval if published else None, kind, scenario.currents.get(
            published.interval if published else None), expected, reason, budget))
        if expected is not None and expected > limit:
            harness.fail(f"{name}: model current 0x{expected:X} of interval {inputs.interval} above the limit "
                         f"0x{limit:X}")
        if reason == R.PMC_REASON_CURRENT:
            harness.fail(f"{name}: LIM_STATUS reason current after interval {published.interval if published else '?'}"
                         f" ({kind}), LIM_CURRENT_NOW {scenario.currents.get(published.interval) if published else '?'}"
                         f", limit 0x{limit:X}")
        if budget < baseline:
            harness.fail(f"{name}: LIM_BUDGET fell from 0x{baseline:X} to 0x{budget:X} ({kind})")
    harness.advance()

    # the move must have been measured, and the current read for it
    moves = [r for r in readings if r[1] != "settled"]
    if not moves:
        harness.fail(f"{name}: no interval with the raise in it was measured: {readings}")
    if any(r[2] is None for r in moves):
        harness.fail(f"{name}: LIM_CURRENT_NOW not compared for every interval of the raise: {readings}")
    final = [r for r in readings if r[1] == "settled" and r[0] is not None][-1:]
    if not final or final[0][2] != after:
        harness.fail(f"{name}: settled current at the raised point {final}, model 0x{after:X}")

    line = (f"{name}: domain {domain} VID {start.vid} -> {target.vid} (ratio {ratio:.3f}), settled currents "
            f"{before / 64:.2f} A -> {after / 64:.2f} A, limit {limit / 64:.2f} A, an interval charged at the new "
            f"V squared and the old 1/V would read {mixed / 64:.2f} A; per interval (number, activity, "
            f"LIM_CURRENT_NOW, model, reason, LIM_BUDGET) {readings}; {len(harness.failures)} mismatches")
    print(line)
    LOG.info(line)
    harness.finish()
