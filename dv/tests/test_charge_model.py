# =============================================================================
# test_charge_model.py : charged supply and its interval means
# =============================================================================

from __future__ import annotations

import random
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from env import ldo_plant as plant  # noqa: E402
from pmc_model import estimator as fixed  # noqa: E402
from pmc_model import ldo  # noqa: E402
from pmc_model.charge import ZONE_BOUND, ZONE_UNDER, ChargedLdoModel, ChargeSums, charged_at_rail, mean_code  # noqa: E402
from pmc_model.charge import charged_code as charged_code_of  # noqa: E402
from pmc_model.estimator import CORES_PER_CLUSTER, NUM_CORES, EstimatorModel, quotient  # noqa: E402
from pmc_model.ldo import (ABOVE, BELOW, BYPASS, FAR_ABOVE, FAR_BELOW, IN_BAND, RAMP,  # noqa: E402
                           REGULATE, Window)

FLOOR = 32


def charged_code(mode: int, count: int, floor: int, cmp: int, vref: int, rail: int, held: bool) -> int:
    """The rule on one cycle's registers, with dropout as the fast loop forms it."""
    view = ldo.ChargeView(mode=mode, count=count, floor=floor, cmp=cmp, thermo=cmp in ldo.THERMOMETER, vref=vref,
                          rail=rail, rlow=rail, boost=held, hold=0, held=held,
                          dropout=ldo.in_dropout(mode, count, cmp))
    return charged_code_of(view)


# =============================================================================
# One cycle
# =============================================================================


def test_zone_edges_in_regulation():
    """Regulating below 255 legs and above the floor, the band charges vref and each other zone its upper edge."""
    for vref, rail in ((60, 64), (0, 4), (100, 115)):
        assert charged_code(REGULATE, 100, FLOOR, FAR_BELOW, vref, rail, False) == max(0, vref - 4)
        assert charged_code(REGULATE, 100, FLOOR, BELOW, vref, rail, False) == max(0, vref - 1)
        assert charged_code(REGULATE, 100, FLOOR, IN_BAND, vref, rail, False) == min(rail, vref)
        assert charged_code(REGULATE, 100, FLOOR, ABOVE, vref, rail, False) == min(rail, vref + 4)
        assert charged_code(REGULATE, 100, FLOOR, FAR_ABOVE, vref, rail, False) == rail


def test_rail_low_end_cases():
    """Every case that the zone does not bound charges R_low."""
    vref, rail = 60, 70
    for mode in (BYPASS, RAMP):
        for code in (FAR_BELOW, BELOW, IN_BAND, ABOVE, FAR_ABOVE):
            assert charged_code(mode, 200, FLOOR, code, vref, rail, False) == rail
    # boost or hold
    for code in (FAR_BELOW, BELOW, IN_BAND, ABOVE):
        assert charged_code(REGULATE, 255, FLOOR, code, vref, rail, True) == rail
        assert charged_code(REGULATE, 100, FLOOR, code, vref, rail, True) == rail
    # dropout, at 255 legs with the supply below the band
    assert charged_code(REGULATE, 255, FLOOR, BELOW, vref, rail, False) == rail
    assert charged_code(REGULATE, 255, FLOOR, FAR_BELOW, vref, rail, False) == rail
    assert charged_code(REGULATE, 255, FLOOR, IN_BAND, vref, rail, False) == vref
    # count at the floor with the supply above the band
    assert charged_code(REGULATE, FLOOR, FLOOR, ABOVE, vref, rail, False) == rail
    assert charged_code(REGULATE, FLOOR, FLOOR, IN_BAND, vref, rail, False) == vref
    assert charged_code(REGULATE, FLOOR + 1, FLOOR, ABOVE, vref, rail, False) == vref + 4
    # codes outside the thermometer set
    for code in ldo.NON_THERMOMETER:
        assert charged_code(REGULATE, 100, FLOOR, code, vref, rail, False) == rail


def test_limits():
    """Never above R_low and never below VID 0."""
    generator = random.Random(7)
    for _ in range(20_000):
        rail = generator.randrange(256)
        charge = charged_code(generator.choice((BYPASS, REGULATE, RAMP)), generator.randrange(256),
                              generator.randrange(256), generator.randrange(16), generator.randrange(256), rail,
                              generator.random() < 0.2)
        assert 0 <= charge <= rail
    assert charged_code(REGULATE, 100, FLOOR, FAR_BELOW, 2, 10, False) == 0
    assert charged_code(REGULATE, 100, FLOOR, ABOVE, 60, 62, False) == 62


# =============================================================================
# Means
# =============================================================================


def test_mean_of_a_constant_code():
    generator = random.Random(3)
    lengths = [256, 257, 400, 999, 4096, 65_535, 65_536] + [generator.randrange(256, 65_537) for _ in range(200)]
    for length in lengths:
        for code in (0, 1, 75, 149, 150, 255):
            assert mean_code(length * code, quotient(length)) == code, (length, code)


def test_mean_at_an_exact_half():
    """Upper code when N is a power of two, lower code otherwise."""
    for length in (256, 1024, 65_536):
        assert mean_code(length * 40 + length // 2, quotient(length)) == 41
    for length in (258, 400, 1000, 65_534):
        assert mean_code(length * 40 + length // 2, quotient(length)) == 40
    # any other mean rounds to the nearest code
    generator = random.Random(5)
    for _ in range(5000):
        length = generator.randrange(256, 65_537)
        total = generator.randrange(length * 256)
        if 2 * total % length == 0 and (2 * total // length) % 2 == 1:
            continue
        assert mean_code(total, quotient(length)) == round(total / length)


def test_sums_take_flags_of_the_interval_and_charges_one_cycle_late():
    """Flags of cycles f..b, charges seen in f+1..b+1, and the charge of cycle 0 dropped."""
    sums = ChargeSums()
    length = 8
    closed = []
    for t in range(3 * length + 2):
        boundary = t % length == length - 1
        regulating = [t == 2 * length - 1] + [False] * (NUM_CORES - 1)
        charges = [t] * NUM_CORES
        found = sums.step(regulating, charges, boundary, t // length, 1 << 44)
        if found is not None:
            closed.append((t, found))
    assert [t for t, _ in closed] == [length, 2 * length, 3 * length]
    first, second, third = (found for _, found in closed)
    assert first.sums[0] == sum(range(1, length + 1))
    assert second.sums[0] == sum(range(length + 1, 2 * length + 1))
    assert not first.flags[0] and second.flags[0] and not third.flags[0]
    assert third.boundary == 3 * length - 1 and third.interval == 2


# =============================================================================
# The estimator with charged supplies
# =============================================================================


def run_estimator(charges_of, flags_of, intervals: int = 5, seed: int = 1) -> EstimatorModel:
    """The estimator on its reset interval with every coefficient valid and one record per core."""
    generator = random.Random(seed)
    model = EstimatorModel()
    model.leak_table = [generator.randrange(1 << 16) for _ in range(64)]
    model.config.leak_axis = 0x0320_3000
    for cluster in range(8):
        model.banks[cluster][0] = [generator.randrange(1 << 16) for _ in range(128)]
        model.coef_valid[cluster] = True
    for domain in range(9):
        model.oppoint[domain] = fixed.OperatingPoint.settled(30_000 + 100 * domain, 80 + domain, 20_000)
    energies = [[generator.randrange(1 << 28) for _ in range(NUM_CORES)] for _ in range(intervals + 2)]
    temperatures = [generator.randrange(-800, 800) for _ in range(9)]
    for t in range(intervals * fixed.INTERVAL_RESET + 60):
        model.ldo_regulating = flags_of(t)
        model.ldo_charge = charges_of(t)
        boundary, *_ = model.begin_cycle()
        model.end_cycle(boundary, None, temperatures)
        number = t // fixed.INTERVAL_RESET
        for core in range(NUM_CORES):
            model.energy[core][number % 2] = energies[number][core]
            model.fresh[core][number % 2] = True
    return model


def test_bypassed_cores_give_release_one_results():
    """With every flag low the charges are ignored and each domain follows the formula without LDOs."""
    generator = random.Random(9)
    noisy = run_estimator(lambda t: [generator.randrange(256) for _ in range(NUM_CORES)],
                          lambda t: [False] * NUM_CORES)
    quiet = run_estimator(lambda t: [0] * NUM_CORES, lambda t: [False] * NUM_CORES)
    assert len(noisy.history) >= 3
    for loud, calm in zip(noisy.history, quiet.history):
        assert [r.power for r in loud.results] == [r.power for r in calm.results]
        assert [r.energy for r in loud.results] == [r.energy for r in calm.results]
        slot = loud.slot
        for domain in range(8):
            energies = loud.core_energy[CORES_PER_CLUSTER * domain:CORES_PER_CLUSTER * (domain + 1)]
            leak = fixed.leakage_power(loud.table, loud.temperature[domain], slot.vid[domain], loud.axis,
                                       loud.scale[domain])
            plain = fixed.domain_result(sum(energies), slot.vsq[domain], slot.length, slot.recip, leak)
            assert loud.results[domain] == plain


def test_regulating_core_charged_at_its_mean_code():
    """A core that regulates for part of an interval is charged at the mean of all its N charges."""
    length = fixed.INTERVAL_RESET
    start = 2 * length + 150

    def flags(t):
        return [t >= start] + [False] * (NUM_CORES - 1)

    def charges(t):
        # the charge seen in cycle t describes cycle t - 1
        return [60 if t - 1 >= start else 89] + [0] * (NUM_CORES - 1)

    model = run_estimator(charges, flags)
    slots = {inputs.interval: inputs.slot for inputs in model.history}
    assert not slots[1].cores[0].regulating
    partial = slots[2]
    assert partial.cores[0].regulating
    expected = round((150 * 89 + (length - 150) * 60) / length)
    assert partial.cores[0].vid == expected
    assert partial.charges.sums[0] == 150 * 89 + (length - 150) * 60
    assert slots[3].cores[0] == fixed.CoreSample(True, 60)


# =============================================================================
# Largest over-charge on the bench regulator
# =============================================================================


def test_over_charge_within_the_zone_bounds():
    """The charge of each zone against the plant supply that the comparators judged.

    The loop of the charged model regulates one core of every cluster at its
    own rail and u, with the load stepping between idle and full issue. Every
    cycle in regulation that is charged at a zone edge must be above the
    supply by no more than the zone's bound, and a whole interval in band, or
    within below and above, by no more than 2.5 or 3.5 steps on its mean.
    """
    generator = random.Random(21)
    model = ChargedLdoModel()
    rails = [20 + 16 * c for c in range(8)]
    trims = [1 + c % 7 for c in range(8)]
    for c in range(8):
        model.set_register(f"LDO_LIMIT[{c}]", trims[c])
        model.set_register(f"LDO_TARGET[{c}]", ldo.target_word(0, 254))
        model.set_register(f"LDO_CTRL[{c}]", ldo.ctrl_word(True, 0x01))
    cores = [CORES_PER_CLUSTER * c for c in range(8)]
    regulators = {k: plant.CoreRegulator(plant.vid_volts(rails[k // 8]), 1) for k in cores}
    supply_vid = {k: float(rails[k // 8]) for k in cores}
    cmp_pins = [ldo.CMP_RESET] * NUM_CORES
    seen = {zone: 0.0 for zone in ZONE_BOUND}
    counts = {zone: 0 for zone in ZONE_BOUND}
    lowest = {zone: 0.0 for zone in ZONE_BOUND}
    # supply behind the code on the pins, and behind the code in the comparator flop
    pin_supply = {k: supply_vid[k] for k in cores}
    flop_supply = dict(pin_supply)
    # reference that the comparators judged against; the charge takes the one of its own cycle
    pin_vref = {k: 0 for k in cores}
    flop_vref = dict(pin_vref)
    moved = 0
    interval = {k: [] for k in cores}
    worst_mean = {"band": 0.0, "near": 0.0}
    lowest_mean = {"band": 0.0, "near": 0.0}
    excluded = 0
    means = {"band": 0, "near": 0}
    slots = {k: 0.0 for k in cores}
    for t in range(30_000):
        windows = [Window(restart=t == 0, take=False, last=t % 50 == 49) for _ in range(8)]
        inputs = ldo.LdoInputs(cmp=list(cmp_pins), core_min=[255] * NUM_CORES, windows=windows,
                               vid_low=list(rails), hold=[False] * 8)
        model.evaluate(inputs)
        for k in cores:
            view = model.charge_views[k]
            mode, code, charge = view.mode, view.cmp, model.next_charge[k]
            edge_charged = mode == REGULATE and code in ZONE_BOUND and not charged_at_rail(view)
            shift = view.vref - flop_vref[k]
            if edge_charged:
                over = charge - flop_supply[k]
                # a reference that moved since the judged cycle moves the charge with it
                assert (-ZONE_UNDER[code] - max(0, -shift) - 1e-9 <= over
                        <= ZONE_BOUND[code] + max(0, shift) + 1e-9), (t, k, code, over, shift)
                if shift == 0:
                    seen[code] = max(seen[code], over)
                    lowest[code] = min(lowest[code], over)
                    counts[code] += 1
                else:
                    moved += 1
            interval[k].append((mode if (edge_charged and shift == 0) or code == FAR_ABOVE else -1, code, charge,
                                flop_supply[k]))
        model.step(inputs)
        flop_supply = dict(pin_supply)
        flop_vref = dict(pin_vref)

        # the plant moves through the cycle, and the pins carry the code at its end
        if t % 997 == 0:
            slots = {k: generator.choice((0.0, 3.0, 15.0)) for k in cores}
        for k in cores:
            cycle = regulators[k].step(plant.vid_volts(rails[k // 8]), model.cores[k].count, slots[k], 1)
            pin_supply[k] = plant.volts_vid(cycle.supply_v)
            cmp_pins[k] = plant.comparator_code(cycle.supply_v, plant.vid_volts(model.cores[k].vref))
            pin_vref[k] = model.cores[k].vref

        if t % 400 == 399:
            for k in cores:
                rows = interval[k]
                interval[k] = []
                # a cycle at the floor or in dropout is charged at R_low, outside the zone bounds, and a
                # cycle whose reference moved is charged against another reference than the judged one
                if not all(mode == REGULATE for mode, *_ in rows):
                    excluded += int(any(mode == -1 for mode, *_ in rows))
                    continue
                code = mean_code(sum(charge for *_, charge, _ in rows), quotient(len(rows)))
                over = code - sum(supply for *_, supply in rows) / len(rows)
                zones = {zone for _, zone, *_ in rows}
                if zones <= {IN_BAND}:
                    worst_mean["band"] = max(worst_mean["band"], over)
                    lowest_mean["band"] = min(lowest_mean["band"], over)
                    means["band"] += 1
                    assert -1.5 - 1e-9 <= over <= 1.5 + 1e-9
                elif zones <= {BELOW, IN_BAND, ABOVE}:
                    worst_mean["near"] = max(worst_mean["near"], over)
                    lowest_mean["near"] = min(lowest_mean["near"], over)
                    means["near"] += 1
                    assert -1.5 - 1e-9 <= over <= 3.5 + 1e-9
    print(f"over-charge per cycle, largest seen in steps: below {seen[BELOW]:.3f}, in band {seen[IN_BAND]:.3f}, "
          f"above {seen[ABOVE]:.3f} over {counts} cycles; interval means in band {worst_mean['band']:.3f}, "
          f"below to above {worst_mean['near']:.3f}, {excluded} intervals with floor or dropout cycles left out; "
          f"under-charge per cycle in band {-lowest[IN_BAND]:.3f}, interval means in band {-lowest_mean['band']:.3f}, "
          f"below to above {-lowest_mean['near']:.3f}; {moved} cycles with a moved reference")
    assert all(counts[zone] > 100 for zone in ZONE_BOUND), counts
    assert means["band"] > 10 and means["near"] > 10, means


# =============================================================================
# Boost of the LDO model
# =============================================================================


def test_boosted_and_held_cycles_charge_the_rail():
    """A hint step of THRESHOLD on a core in band charges R_low for the boost and each held cycle."""
    model = ChargedLdoModel()
    rail, trim, hold = 100, 2, 3
    model.set_register("LDO_LIMIT[0]", trim)
    model.set_register("LDO_TARGET[0]", ldo.target_word(0, 254))
    model.set_register("LDO_CTRL[0]", ldo.ctrl_word(True, 0x01))
    model.set_register("LDO_BOOST[0]", ldo.boost_word(True, window=1, threshold=4, hold=hold))
    vid_low = [rail] + [0] * 7
    seen = []
    for t in range(60):
        windows = [Window(restart=t % 5 == 4, take=False, last=t % 5 == 4)] + [Window()] * 7
        hint = [4 if t >= 40 else 0] + [0] * (NUM_CORES - 1)
        inputs = ldo.LdoInputs(cmp=[IN_BAND] * NUM_CORES, core_min=[255] * NUM_CORES, windows=windows,
                               vid_low=vid_low, hold=[False] * 8, hint=hint)
        model.step(inputs)
        seen.append((model.cores[0].mode, model.cores[0].trim, model.cores[0].count, model.charge[0]))
    # seen[t] holds the flops of cycle t + 1, whose charge describes cycle t
    assert seen[38][:2] == (REGULATE, trim)
    in_band = rail - trim
    assert [charge for *_, charge in seen[36:40]] == [in_band] * 4
    assert [charge for *_, charge in seen[40:44]] == [rail] * (1 + hold)
    assert seen[44][3] == in_band
    assert [count for _, _, count, _ in seen[40:44]] == [ldo.LEGS_MAX] * (1 + hold)
    assert model.clusters[0].boosts == 1
