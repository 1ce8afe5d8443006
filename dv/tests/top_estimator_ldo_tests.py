# =============================================================================
# top_estimator_ldo_tests.py : estimator accuracy with regulating cores
# =============================================================================

from __future__ import annotations

import logging
import random
import sys
from collections import Counter, defaultdict
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap as R  # noqa: E402
from env import as_int  # noqa: E402
from env import ldo_plant as plant  # noqa: E402
from pmc_model import ldo  # noqa: E402
from pmc_model.charge import ZONE_BOUND, ZONE_EDGE, ZONE_UNDER, ChargedLdoModel, charged_at_rail  # noqa: E402
from pmc_model.estimator import NUM_CLUSTERS, NUM_DOMAINS  # noqa: E402
from pmc_model.evt import NUM_CORES  # noqa: E402
from pmc_model.ldo import ABOVE, BELOW, FAR_ABOVE, FAR_BELOW, IN_BAND, REGULATE, THERMOMETER  # noqa: E402
from top_estimator_tests import (TARGET_PERCENT, AccuracyMeter, Harness, OperatingPointTracker,  # noqa: E402
                                 accuracy_round, directed_traffic, next_strobe, program_pstates, pstate_rows,
                                 random_plan, settle)
from top_ldo_loop_tests import find_unit, ldo_offset  # noqa: E402

LOG = logging.getLogger("cocotb.estimator_ldo")

CORES_PER_CLUSTER = 8
LDO_TARGET_RISE = 0 | 254 << 8     # a code of 255 is above UPPER, so u climbs to LIMIT
VTR_WINDOW_ONE = 1 | 2 << 16 | 4 << 24
BOOST_OFFSET = 0xFC0
MAX_PORT_MISMATCHES = 40

# ---- Layouts of the probed unit ports --------------------------------------------

CORE_FIELD = 17
WINDOW_FIELD = 5
OPPOINT_FIELD = 81
OPPOINT_VID_LOW = 72


def field(word: int, index: int, width: int) -> int:
    return (word >> (width * index)) & ((1 << width) - 1)


def boost_word(enable: bool, window: int = 2, threshold: int = 4, hold: int = 32) -> int:
    return int(enable) | window << 8 | threshold << 16 | hold << 24


def boost_offset(cluster: int) -> int:
    header = getattr(R, "PMC_LDO_BOOST", None)
    offset = BOOST_OFFSET + 4 * cluster
    if header is not None and header(cluster) != offset:
        raise AssertionError(f"pmc_regs.h gives LDO_BOOST[{cluster}] at 0x{header(cluster):03X}")
    return offset


class LdoPorts:
    """pmc_ldo's inputs from the other units in one cycle, at its falling edge."""

    NAMES = ("window_i", "oppoint_i", "hold_i", "core_min_i", "warning_i", "emergency_now_i", "fault_clear_i",
             "clear_i", "core_o")

    def __init__(self, unit, pwe, dut) -> None:
        words = {name: as_int(getattr(unit, name)) for name in self.NAMES}
        words["ldo_core_i"] = as_int(pwe.ldo_core_i)
        words["legs"] = as_int(dut.ldo_legs_o)
        words["vref"] = as_int(dut.ldo_vref_o)
        self.unknown = [name for name, value in words.items() if value < 0]
        self.words = {name: max(value, 0) for name, value in words.items()}

    def inputs(self, cmp: list[int]) -> ldo.LdoInputs:
        w = self.words
        return ldo.LdoInputs(
            cmp=cmp,
            core_min=[field(w["core_min_i"], k, 8) for k in range(NUM_CORES)],
            warning=[bool(w["warning_i"] >> m & 1) for m in range(2 * NUM_CORES)],
            emergency_now=[bool(w["emergency_now_i"] >> k & 1) for k in range(NUM_CORES)],
            windows=[ldo.Window.decode(field(w["window_i"], c, WINDOW_FIELD)) for c in range(NUM_CLUSTERS)],
            vid_low=[field(w["oppoint_i"], c, OPPOINT_FIELD) >> OPPOINT_VID_LOW & 0xFF for c in range(NUM_CLUSTERS)],
            hold=[bool(w["hold_i"] >> c & 1) for c in range(NUM_CLUSTERS)],
            fault_clear=w["fault_clear_i"], clear=w["clear_i"])

    def cores(self, name: str) -> list[tuple[int, int]]:
        """Regulating flag and charge per core of core_o or ldo_core_i."""
        word = self.words[name]
        return [(field(word, k, CORE_FIELD) >> 16 & 1, field(word, k, CORE_FIELD) & 0xFF) for k in range(NUM_CORES)]


class LdoHarness(Harness):
    """The estimator harness with pmc_ldo's cores modelled cycle by cycle.

    The comparator codes and issue hints are driven by the bench, and the
    other inputs of pmc_ldo are sampled at its ports. The charged LDO model
    gives every core's regulating flag and charge, which feed the estimator
    model. ldo_legs_o and ldo_vref_o, pmc_ldo's core_o and pmc_pwe's
    ldo_core_i must equal the model in every cycle.
    """

    def __init__(self, dut, seed: int) -> None:
        super().__init__(dut, seed, 0.0)
        self.ldo_unit = find_unit(dut, "ldo", ("legs_o", "vref_o", "core_o", "window_i"), "PMC_LDO_UNIT")
        self.pwe = find_unit(dut, "pwe", ("ldo_core_i", "estimate_o"), "PMC_PWE_UNIT")
        if len(self.pwe.ldo_core_i) != CORE_FIELD * NUM_CORES:
            raise AssertionError(f"ldo_core_i is {len(self.pwe.ldo_core_i)} bits, not 64 x {CORE_FIELD}")
        self.ldo = ChargedLdoModel()
        self.ports: dict[int, LdoPorts] = {}
        self.cmp_driven: dict[int, list[int]] = {}
        self.hints_driven: dict[int, list[int]] = {}
        self.ldo_changes: dict[int, list[tuple[str, int]]] = defaultdict(list)
        self.sampler = None
        self.script = None
        self.hint_script = None
        self.port_mismatches = 0
        self.regulating = Counter()
        self.stats_ldo = Counter()
        self.vids: set[int] = set()
        # plant on every core of cluster 0, for the over-charge against the true supply
        self.plant_cores = list(range(CORES_PER_CLUSTER))
        self.regulators = {k: plant.CoreRegulator(plant.vid_volts(60), 1) for k in self.plant_cores}
        self.plant_slots = {k: 0.0 for k in self.plant_cores}
        self.pin_supply: dict[int, dict[int, float]] = {}
        self.pin_vref: dict[int, dict[int, int]] = {}
        self.moved_reference = 0
        self.clamped_cycles = 0
        self.over = {zone: -99.0 for zone in ZONE_BOUND}
        self.under = {zone: -99.0 for zone in ZONE_BOUND}
        self.over_cycles = Counter()
        self.interval_flags = [0] * NUM_CORES
        self.interval_charges: list[set[int]] = [set() for _ in range(NUM_CORES)]

    async def start(self) -> None:
        await super().start()
        self.sampler = cocotb.start_soon(self._sample())

    def now_codes(self, t: int) -> list[int]:
        return [IN_BAND] * NUM_CORES if self.script is None else self.script(t)

    async def _sample(self) -> None:
        dut, env = self.dut, self.env
        while True:
            await FallingEdge(dut.clk_i)
            if self.cycle0 is None or env.clock_reset.in_reset:
                continue
            t = self.now
            self.ports[t] = LdoPorts(self.ldo_unit, self.pwe, dut)

            # codes and hints driven now reach the input flops at the edge that ends cycle t
            codes = self.now_codes(t)
            legs = self.ports[t].words["legs"]
            supplies = {}
            judged_vref = {}
            if t % 311 == 0:
                self.plant_slots = {k: self.random.choice((0.0, 3.0, 15.0)) for k in self.plant_cores}
            for k in self.plant_cores:
                c = k // CORES_PER_CLUSTER
                rail_v = plant.vid_volts(env.regulator.rails[c].vid)
                cycle = self.regulators[k].step(rail_v, field(legs, k, 8), self.plant_slots[k], 1)
                supplies[k] = plant.volts_vid(cycle.supply_v)
                vref = field(self.ports[t].words["vref"], k, 8)
                codes[k] = plant.comparator_code(cycle.supply_v, plant.vid_volts(vref))
                judged_vref[k] = vref
            self.pin_supply[t] = supplies
            self.pin_vref[t] = judged_vref
            env.ldo.codes = codes
            env.ldo.apply()
            self.cmp_driven[t] = list(codes)
            hints = [0] * NUM_CORES if self.hint_script is None else self.hint_script(t)
            env.hints.hints = list(hints)
            env.hints.apply()
            self.hints_driven[t] = hints

    # ---- LDO settings -----------------------------------------------------------

    async def ldo_write(self, offset: int, name: str, data: int) -> None:
        completion = await self.write(offset, data)
        if not completion.error:
            self.ldo_changes[self.model_cycle(completion) + 1].append((name, data))

    # ---- model in step ------------------------------------------------------------

    def _port_mismatch(self, text: str) -> None:
        self.port_mismatches += 1
        if self.port_mismatches <= MAX_PORT_MISMATCHES:
            self.fail(text)

    def advance(self) -> None:
        if self.cycle0 is None:
            return
        last = self.now - 1
        model, unit = self.model, self.ldo
        while model.cycle <= last:
            t = model.cycle
            ports = self.ports.pop(t, None)
            cmp = self.cmp_driven.pop(t, None)
            hints = self.hints_driven.get(t - 1, [0] * NUM_CORES)
            self.hints_driven.pop(t - 2, None)
            if ports is None or cmp is None:
                self.fail(f"cycle {t}: no sample of pmc_ldo's ports")
                ports = ports or LdoPorts(self.ldo_unit, self.pwe, self.dut)
                cmp = cmp or [IN_BAND] * NUM_CORES
            elif ports.unknown:
                self._port_mismatch(f"cycle {t}: {ports.unknown} unknown")
            for name, data in self.ldo_changes.pop(t, []):
                unit.set_register(name, data)
            inputs = ports.inputs(cmp)
            inputs.hint = list(hints)
            unit.evaluate(inputs)

            # outputs of the cycle from the model's flops
            regulating = unit.regulating()
            charges = list(unit.charge)
            self._compare(t, ports, regulating, charges)
            self._over_charge(t, inputs)
            self._count(t, regulating, inputs)

            unit.step(inputs)
            self._interval_figures(regulating, charges, t == model.estimator.next_boundary)
            model.estimator.ldo_regulating = regulating
            model.estimator.ldo_charge = charges
            count = len(model.boundaries)
            model.step(self.beats.pop(t, None))
            expected = model.boundaries[-1][1] if len(model.boundaries) > count else None
            seen = self.strobes.pop(t, None)
            if expected != seen:
                self.fail(f"cycle {t}: interval strobe number {seen}, expected {expected}")
            for slot in model.estimator.slots:
                if slot is not None and slot.charges is not None and slot.end == t - 1:
                    self.vids.update(core.vid for core in slot.cores if core.regulating)

    def _compare(self, t: int, ports: LdoPorts, regulating: list[bool], charges: list[int]) -> None:
        legs = [field(ports.words["legs"], k, 8) for k in range(NUM_CORES)]
        vrefs = [field(ports.words["vref"], k, 8) for k in range(NUM_CORES)]
        if legs != self.ldo.legs() or vrefs != self.ldo.vrefs():
            bad = [k for k in range(NUM_CORES) if legs[k] != self.ldo.legs()[k] or vrefs[k] != self.ldo.vrefs()[k]]
            k = bad[0]
            self._port_mismatch(f"cycle {t}: core {k} ldo_legs_o {legs[k]} ldo_vref_o {vrefs[k]}, the LDO model "
                                f"gives {self.ldo.legs()[k]} and {self.ldo.vrefs()[k]} ({len(bad)} cores differ)")
        expected = [(int(flag), charge) for flag, charge in zip(regulating, charges)]
        for name in ("core_o", "ldo_core_i"):
            seen = ports.cores(name)
            if seen != expected:
                bad = [k for k in range(NUM_CORES) if seen[k] != expected[k]]
                k = bad[0]
                state = self.ldo.cores[k]
                self._port_mismatch(f"cycle {t}: {name} of core {k} (regulating, charge) {seen[k]}, expected "
                                    f"{expected[k]} ({len(bad)} cores differ; core now mode {state.mode} count "
                                    f"{state.count} cmp {state.cmp:04b} vref {state.vref} hold {state.hold})")
            self.stats_ldo[f"{name} cycles compared"] += 1

    def _over_charge(self, t: int, inputs: ldo.LdoInputs) -> None:
        """Charge formed in cycle t against the plant supply behind the code in the comparator flop."""
        judged = self.pin_supply.pop(t - 1, None)
        judged_vref = self.pin_vref.pop(t - 1, None)
        self.pin_supply.pop(t - 2, None)
        self.pin_vref.pop(t - 2, None)
        if judged is None or judged_vref is None:
            return
        for k in self.plant_cores:
            view = self.ldo.charge_views[k]
            if view.mode != REGULATE or view.cmp not in ZONE_BOUND or charged_at_rail(view):
                continue
            over = self.ldo.next_charge[k] - judged[k]
            # the charge takes the reference of its own cycle, the comparators judged the one before
            if view.vref != judged_vref[k]:
                self.moved_reference += 1
                continue
            self.over[view.cmp] = max(self.over[view.cmp], over)
            self.over_cycles[view.cmp] += 1
            if over > ZONE_BOUND[view.cmp] + 1e-9:
                self.fail(f"cycle {t}: core {k} charged {self.ldo.next_charge[k]} with supply {judged[k]:.3f} in "
                          f"zone {view.cmp:04b}, over-charge {over:.3f} steps above {ZONE_BOUND[view.cmp]}")
            # a charge held down at R_low, below the zone's level, is outside the under-charge bound
            if self.ldo.next_charge[k] < view.vref + ZONE_EDGE[view.cmp]:
                self.clamped_cycles += 1
                continue
            self.under[view.cmp] = max(self.under[view.cmp], -over)
            if -over > ZONE_UNDER[view.cmp] + 1e-9:
                self.fail(f"cycle {t}: core {k} charged {self.ldo.next_charge[k]} with supply {judged[k]:.3f} in "
                          f"zone {view.cmp:04b}, under-charge {-over:.3f} steps above {ZONE_UNDER[view.cmp]}")

    def _interval_figures(self, regulating: list[bool], charges: list[int], boundary: bool) -> None:
        for k, flag in enumerate(regulating):
            self.interval_flags[k] += int(flag)
            if flag:
                self.interval_charges[k].add(charges[k])
        if not boundary:
            return
        length = self.model.estimator.length
        for k in range(NUM_CORES):
            if 0 < self.interval_flags[k] < length:
                self.stats_ldo["intervals with part-time regulation"] += 1
            if len(self.interval_charges[k]) > 1:
                self.stats_ldo["intervals with a varying charge"] += 1
        self.interval_flags = [0] * NUM_CORES
        self.interval_charges = [set() for _ in range(NUM_CORES)]

    def _count(self, t: int, regulating: list[bool], inputs: ldo.LdoInputs) -> None:
        stats = self.stats_ldo
        for k, flag in enumerate(regulating):
            state = self.ldo.cores[k]
            view = self.ldo.charge_views[k]
            if flag:
                self.regulating[k // CORES_PER_CLUSTER] += 1
                stats["regulating core cycles"] += 1
                if view.held:
                    stats["boosted or held cycles"] += 1
                elif view.dropout:
                    stats["dropout cycles"] += 1
                elif state.count == self.ldo.clusters[k // CORES_PER_CLUSTER].copy.floor and state.cmp == ABOVE:
                    stats["floor cycles above the band"] += 1
                elif state.cmp in (FAR_ABOVE, FAR_BELOW):
                    stats["far zone cycles"] += 1
            elif state.mode != ldo.BYPASS:
                stats["ramp cycles"] += 1

    def charge_report(self) -> None:
        LOG.info("LDO cycles: %s", dict(self.stats_ldo))
        line = ("charge against the plant, largest over-charge and under-charge in steps: "
                + ", ".join(f"{name} {self.over[zone]:.3f} and {self.under[zone]:.3f} over {self.over_cycles[zone]} "
                            f"cycles" for name, zone in (("below", BELOW), ("in band", IN_BAND), ("above", ABOVE)))
                + f", {self.moved_reference} cycles with a moved reference left out, {self.clamped_cycles} cycles "
                f"held down at R_low left out of the under-charge")
        LOG.info(line)
        print(line)

    def finish(self) -> None:
        if self.port_mismatches > MAX_PORT_MISMATCHES:
            self.fail(f"{self.port_mismatches} port mismatches in all")
        super().finish()


MASKS = (0xFF, 0x0F, 0xA5, 0xFE, 0x01, 0x7E, 0xF0, 0x5A)


async def enable_regulation(harness: LdoHarness, masks=MASKS, limits=None) -> None:
    """Trimming at VTR_LIMIT 0 on every cluster, so that windows are counted, and LDO control that climbs.

    Cluster c regulates its cores of MASK with LIMIT 1 + 2c (1 to 15) unless
    limits are given, so the references spread below every rail point.
    """
    limits = limits or [1 + 2 * c for c in range(NUM_CLUSTERS)]
    for c in range(NUM_CLUSTERS):
        await harness.write(R.PMC_VTR_LIMIT(c), 0)
        await harness.write(R.PMC_VTR_WINDOW(c), VTR_WINDOW_ONE)
        await harness.write(R.PMC_VTR_CTRL(c), 1)
        await harness.ldo_write(ldo_offset("LIMIT", c), f"LDO_LIMIT[{c}]", limits[c])
        await harness.ldo_write(ldo_offset("TARGET", c), f"LDO_TARGET[{c}]", LDO_TARGET_RISE)
    for c in range(NUM_CLUSTERS):
        await harness.ldo_write(ldo_offset("CTRL", c), f"LDO_CTRL[{c}]", 1 | masks[c] << 8)


async def ldo_accuracy_setup(dut, seed: int) -> LdoHarness:
    harness = LdoHarness(dut, seed)
    await harness.start()
    await harness.calibrate_sensors()
    await harness.program_coefficients(list(range(NUM_CLUSTERS)))
    await harness.write_coefficient(0, 1)
    await harness.program_leakage()
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await harness.commit_coefficients(list(range(NUM_CLUSTERS)))
    await harness.commit_leakage()
    return harness


# =============================================================================
# Comparator and hint scripts
# =============================================================================


class ZoneScript:
    """Comparator codes per cluster that move the charge inside intervals.

    Cluster 0 follows the plant. Cluster 1 draws a zone every cycle, cluster
    2 holds the supply below the band (dropout at 255 legs), cluster 3 above
    it (the count walks to the floor), cluster 4 changes zone every few tens
    of cycles, clusters 5 and 6 sit in band or drift while their hints step
    for boosts, and cluster 7 stays in band while its mask toggles.
    """

    WEIGHTS = ((FAR_BELOW, 1), (BELOW, 3), (IN_BAND, 8), (ABOVE, 3), (FAR_ABOVE, 1))

    def __init__(self, generator: random.Random) -> None:
        self.random = generator
        self.zones = [code for code, weight in self.WEIGHTS for _ in range(weight)]
        self.segment = [IN_BAND] * NUM_CORES
        self.quiet = False

    def __call__(self, t: int) -> list[int]:
        codes = [IN_BAND] * NUM_CORES
        if self.quiet:
            return codes
        for k in range(NUM_CORES):
            c = k // CORES_PER_CLUSTER
            if c == 1 or c == 6:
                codes[k] = self.random.choice(self.zones)
            elif c == 2:
                codes[k] = BELOW if (t // 150) % 3 else FAR_BELOW
            elif c == 3:
                codes[k] = ABOVE if (t // 700) % 4 else IN_BAND
            elif c == 4:
                if self.random.random() < 1 / 37:
                    self.segment[k] = self.random.choice(THERMOMETER)
                codes[k] = self.segment[k]
            elif c == 7:
                codes[k] = ABOVE if (t // 300) % 2 else IN_BAND
        return codes


class HintScript:
    """Idle-to-full hint steps on clusters 5 and 6, at random times, one core group at a time."""

    def __init__(self, generator: random.Random) -> None:
        self.random = generator
        self.hints = [0] * NUM_CORES

    def __call__(self, t: int) -> list[int]:
        for k in range(5 * CORES_PER_CLUSTER, 7 * CORES_PER_CLUSTER):
            if self.random.random() < 1 / 90:
                self.hints[k] = 15 if self.hints[k] < 8 else self.random.choice((0, 2))
        return list(self.hints)


# =============================================================================
# Tests
# =============================================================================


class EnergyCheck:
    """ACC_ENERGY of every domain against the model, counted from a snapshot taken once the rails settle.

    The energy of intervals in which a rail request waited behind another is
    not modelled exactly, so only the energy added after the first snapshot
    is compared.
    """

    def __init__(self, harness: LdoHarness) -> None:
        self.harness = harness
        self.baseline: tuple[list[int], tuple[int, ...]] | None = None
        self.compared = 0

    async def snapshot(self) -> None:
        harness = self.harness
        snapshot = await harness.write(R.PMC_GLB_SNAPSHOT, 1)
        seen = []
        for domain in range(NUM_DOMAINS):
            low = await harness.read(R.PMC_ACC_ENERGY_LO(domain))
            high = await harness.read(R.PMC_ACC_ENERGY_HI(domain))
            seen.append(high.rdata << 32 | low.rdata)
        harness.advance()
        expected = harness.model.accumulated_before(harness.model_cycle(snapshot))
        if self.baseline is not None:
            for domain in range(NUM_DOMAINS):
                added = (seen[domain] - self.baseline[0][domain]) % (1 << 64)
                modelled = (expected[domain] - self.baseline[1][domain]) % (1 << 64)
                self.compared += 1
                if added != modelled:
                    harness.fail(f"cycle {harness.model_cycle(snapshot)}: ACC_ENERGY[{domain}] added 0x{added:X} "
                                 f"since the first snapshot, expected 0x{modelled:X}")
        self.baseline = (seen, expected)


async def check_intervals(harness: LdoHarness, meter: AccuracyMeter, energy: EnergyCheck, count: int) -> None:
    """Every published power and the current against the model, then the register view and the energy."""
    for index in range(count):
        await next_strobe(harness)
        await harness.env.cycles(45)
        await meter.measure()
        await harness.check_interval()
        await energy.snapshot()


@cocotb.test()
async def estimator_ldo_charge_inside_intervals(dut):
    """Charges that change inside intervals, every published estimate field against the model.

    Regulation starts at window ends inside intervals, cluster 7's mask
    toggles so that its cores ramp to bypass and enter again mid-interval,
    and the comparator scripts give dropout, floor cycles above the band,
    far zones and zone changes every cycle. Clusters 5 and 6 boost from
    their hints. Cluster 0 runs on the bench plant, so its charges are also
    checked against the true supply.
    """
    harness = await ldo_accuracy_setup(dut, seed=43)
    harness.script = ZoneScript(random.Random(5))
    harness.hint_script = HintScript(random.Random(6))
    meter = AccuracyMeter(harness, "estimator_ldo_charge_inside_intervals")
    meter.tracker = OperatingPointTracker(harness, {domain: pstate_rows() for domain in range(NUM_DOMAINS)})
    await program_pstates(harness)
    traffic = cocotb.start_soon(directed_traffic(harness, random_plan(harness.random)))

    await settle(harness, [16, 20, 24, 12, 28, 18, 22, 14, 10])
    await enable_regulation(harness, limits=[5, 9, 6, 7, 8, 6, 7, 4])
    for c in (5, 6):
        await harness.ldo_write(boost_offset(c), f"LDO_BOOST[{c}]", boost_word(True))
    await harness.configure(R.PMC_PWE_INTERVAL, 1000)
    await harness.env.cycles(6 * 1000)
    energy = EnergyCheck(harness)
    await energy.snapshot()

    for round_index, length in enumerate((1000, 1024, 700)):
        if round_index:
            await harness.configure(R.PMC_PWE_INTERVAL, length)
            await next_strobe(harness, skip=2)
        for _ in range(3):
            # cluster 7 leaves and re-enters regulation at random points of the interval
            await harness.env.cycles(harness.random.randrange(50, length // 2))
            await harness.ldo_write(ldo_offset("CTRL", 7), "LDO_CTRL[7]", 1 | 0x0F << 8)
            await harness.env.cycles(harness.random.randrange(20, 200))
            await harness.ldo_write(ldo_offset("CTRL", 7), "LDO_CTRL[7]", 1 | MASKS[7] << 8)
            await check_intervals(harness, meter, energy, 1)
        await check_intervals(harness, meter, energy, 2)
    traffic.cancel()
    harness.advance()
    meter.report()
    harness.charge_report()
    stats = harness.stats_ldo
    for name in ("boosted or held cycles", "dropout cycles", "floor cycles above the band", "far zone cycles",
                 "ramp cycles", "intervals with part-time regulation", "intervals with a varying charge"):
        if stats[name] == 0:
            harness.fail(f"no {name} reached")
    if harness.over_cycles[IN_BAND] == 0:
        harness.fail("no cycle of the plant cores measured in band")
    if any(harness.over_cycles[zone] == 0 for zone in ZONE_BOUND):
        harness.fail(f"plant cores missed a zone: {dict(harness.over_cycles)}")
    if meter.samples == 0 or stats["core_o cycles compared"] == 0 or energy.compared == 0:
        harness.fail("nothing compared")
    harness.finish()


@cocotb.test()
async def target2_regulating_sweep(dut):
    """Accuracy with regulating cores over the P-state table from 0.45 V to 1.2 V.

    Every cluster enables LDO control with its own LIMIT and MASK, and a
    code of 255 on every monitor lifts each enabled core's u by one per
    counted window up to its LIMIT. The cores then regulate at R_low - u,
    and at every rail point the estimator charges them at their mean charged
    supply. Every published power must match the model bit-exactly and stay
    inside the 0.25 % target of the float64 model.
    """
    harness = await ldo_accuracy_setup(dut, seed=41)
    meter = AccuracyMeter(harness, "target2_regulating_sweep")
    meter.tracker = OperatingPointTracker(harness, {domain: pstate_rows() for domain in range(NUM_DOMAINS)})
    await program_pstates(harness)
    traffic = cocotb.start_soon(directed_traffic(harness, random_plan(harness.random)))

    rounds = [[(r * NUM_DOMAINS + d) % 32 for d in range(NUM_DOMAINS)] for r in range(4)]
    rounds.append([31] * NUM_DOMAINS)
    rounds.append([2] * NUM_DOMAINS)
    await sweep(harness, meter, rounds, (256, 1000, 400, 4096, 300, 2000))
    traffic.cancel()
    target2_verdict(harness, meter)


@cocotb.test()
async def target2_regulating_low_middle_high(dut):
    """Accuracy with regulating cores whose charges move, on rails at low, middle and high VIDs.

    Every domain sits at VID 10, then 77, then 150, while the comparator
    scripts move the zones of most clusters inside every interval.
    """
    harness = await ldo_accuracy_setup(dut, seed=47)
    harness.script = ZoneScript(random.Random(8))
    harness.hint_script = HintScript(random.Random(9))
    meter = AccuracyMeter(harness, "target2_regulating_low_middle_high")
    meter.tracker = OperatingPointTracker(harness, {domain: pstate_rows() for domain in range(NUM_DOMAINS)})
    await program_pstates(harness)
    traffic = cocotb.start_soon(directed_traffic(harness, random_plan(harness.random)))
    for c in (5, 6):
        await harness.ldo_write(boost_offset(c), f"LDO_BOOST[{c}]", boost_word(True))
    await sweep(harness, meter, [[2] * NUM_DOMAINS, [16] * NUM_DOMAINS, [31] * NUM_DOMAINS], (400, 1024, 2000))
    traffic.cancel()
    harness.charge_report()
    target2_verdict(harness, meter, spread=False)
    for low, high in ((0, 10), (60, 80), (135, 150)):
        if not any(low <= vid <= high for vid in harness.vids):
            harness.fail(f"no regulating mean code between VID {low} and {high}: {sorted(harness.vids)}")


async def sweep(harness: LdoHarness, meter: AccuracyMeter, rounds, lengths) -> None:
    for index, entries in enumerate(rounds):
        confirmed = await settle(harness, entries)
        # a VTR_LIMIT write needs a known point on the untrimmed table
        if index == 0:
            await enable_regulation(harness)
        # LIMIT windows of one interval each bring u to its limit before the rounds measure
        await harness.env.cycles(18 * 400)
        await accuracy_round(harness, meter, lengths[index % len(lengths)], 3)
        harness.advance()
        LOG.info("round %d entries %s settled at cycle %d, regulating core cycles per cluster %s", index, entries,
                 confirmed, dict(harness.regulating))


def target2_verdict(harness: LdoHarness, meter: AccuracyMeter, spread: bool = True) -> None:
    meter.report()
    LOG.info("regulating mean codes seen: %d, from %s to %s", len(harness.vids), min(harness.vids, default=None),
             max(harness.vids, default=None))
    if not harness.regulating or len(harness.regulating) < NUM_CLUSTERS:
        harness.fail(f"clusters without a regulating core: {dict(harness.regulating)}")
    if spread and (not harness.vids or min(harness.vids) > 10 or max(harness.vids) < 130):
        harness.fail(f"regulating mean codes cover {sorted(harness.vids)[:3]}..{sorted(harness.vids)[-3:]}, "
                     f"not the voltage range")
    if meter.samples == 0:
        harness.fail("target 2: no sample measured")
    if meter.worst * 100 >= TARGET_PERCENT:
        harness.fail(f"target 2: worst relative error {100 * meter.worst:.4f} % at {meter.worst_case}")
    harness.finish()
