# =============================================================================
# test_ldo_plant.py : bench LDO plant on its own, without the controller
# =============================================================================

from __future__ import annotations

import math
import sys
from pathlib import Path

import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
for folder in ("dv", "dv/common", "dv/model", "dv/tests"):
    if str(REPO_ROOT / folder) not in sys.path:
        sys.path.insert(0, str(REPO_ROOT / folder))

from env import ldo_plant as ldo  # noqa: E402
from env.ldo_plant import (ABOVE, BELOW, FAR_ABOVE, FAR_BELOW, IN_BAND, LEGS, CoreRegulator, FastLoop,  # noqa: E402
                     comparator_code, settle, step_undershoot_bound, vid_volts)
from env.margin import MarginModel, MarginSettings, RailPlant, core_spread_steps  # noqa: E402

VID_E = 100
DIVIDER = 148


def regulator() -> CoreRegulator:
    return CoreRegulator(vid_volts(VID_E), DIVIDER)


def test_comparator_zones():
    """Each zone of the five, one microvolt either side of every comparator."""
    reference = 0.9
    cases = [(-0.021, FAR_BELOW), (-0.019, BELOW), (-0.006, BELOW), (-0.004, IN_BAND), (0.004, IN_BAND),
             (0.006, ABOVE), (0.019, ABOVE), (0.021, FAR_ABOVE)]
    for offset, code in cases:
        assert comparator_code(reference + offset, reference) == code, offset
    assert comparator_code(reference - 0.020 + 1e-6, reference) == BELOW
    assert comparator_code(reference + 0.005 + 1e-6, reference) == ABOVE


def test_full_conductance_drop():
    """All 255 legs pass the full-load current at 20 mV drop at the reference point."""
    core = regulator()
    rail = vid_volts(VID_E)
    load = core.load_siemens(ldo.FULL_SLOTS, DIVIDER)
    supply = core.static_supply(rail, LEGS, load)
    assert abs((rail - supply) - ldo.FULL_DROP_V * supply / core.reference_v) < 1e-9
    assert abs(core.leg_siemens * LEGS * 0.020 - core.full_amps) < 1e-9


def test_exact_step_conserves_charge():
    """Rail current over a settled cycle equals the load current, and the step is exact at any split."""
    core = regulator()
    rail = vid_volts(VID_E)
    for legs in (255, 120, 40):
        for _ in range(50):
            cycle = core.step(rail, legs, 7, DIVIDER)
        load = core.load_siemens(7, DIVIDER) * cycle.supply_v
        assert abs(cycle.amps - load) < 1e-9 * load
    # two half cycles at a halved capacitance time are one cycle
    first, second = regulator(), regulator()
    first.supply_v = second.supply_v = rail - 0.05
    whole = first.step(rail, 60, 15, DIVIDER).supply_v
    second.capacitance *= 2.0
    second.step(rail, 60, 15, DIVIDER)
    half = second.step(rail, 60, 15, DIVIDER).supply_v
    assert abs(whole - half) < 1e-12


@pytest.mark.parametrize("trim, slots", [(2, 0), (4, 0), (5, 15), (7, 0), (7, 15), (10, 15)])
def test_band_held_at_steady_load(trim, slots):
    """A core regulating at R_low - u holds the near band once the count has walked down from 255."""
    core = regulator()
    reference = vid_volts(VID_E - trim)
    loop, supplies = settle(core, vid_volts(VID_E), reference, slots, DIVIDER)
    tail = supplies[-500:]
    print(f"ldo plant: u {trim} slots {slots} count {loop.count} supply {1e3 * (min(tail) - reference):+.2f} to "
          f"{1e3 * (max(tail) - reference):+.2f} mV about the reference")
    assert ldo.FLOOR <= loop.count < LEGS
    assert all(abs(v - reference) < ldo.NEAR_V for v in tail)


def test_floor_and_dropout_edges():
    """Too little load for the floor sits above the band, and too little headroom sits below it."""
    core = regulator()
    loop, supplies = settle(core, vid_volts(VID_E), vid_volts(VID_E - 10), 0, DIVIDER)
    assert loop.count == ldo.FLOOR and supplies[-1] > vid_volts(VID_E - 10) + ldo.NEAR_V
    core = regulator()
    loop, supplies = settle(core, vid_volts(VID_E), vid_volts(VID_E - 1), 15, DIVIDER)
    assert loop.count == LEGS and supplies[-1] < vid_volts(VID_E - 1) - ldo.NEAR_V


@pytest.mark.parametrize("trim", [5, 7, 9])
def test_step_undershoot_within_bound(trim):
    """An idle-to-full step on a settled regulator stays inside the bound and returns to the band in time."""
    core = regulator()
    rail = vid_volts(VID_E)
    reference = vid_volts(VID_E - trim)
    loop, _ = settle(core, rail, reference, 0, DIVIDER)
    idle_count = loop.count
    bound, cycles = step_undershoot_bound(regulator(), rail, reference, idle_count, ldo.FULL_SLOTS, DIVIDER)
    deepest, back = 0.0, None
    for cycle in range(400):
        supply = core.step(rail, loop.count, ldo.FULL_SLOTS, DIVIDER)
        deepest = max(deepest, reference - supply.lowest_v)
        code = comparator_code(supply.supply_v, reference)
        if back is None and code == IN_BAND:
            back = cycle
        loop.step(code)
    print(f"ldo plant: u {trim} idle count {idle_count}, idle-to-full undershoot {1e3 * deepest:.1f} mV of bound "
          f"{1e3 * bound:.1f} mV, in band after {back} cycles of bound {cycles}")
    assert deepest <= bound + 1e-9
    assert back is not None and back <= cycles


def raised_cosine(depth_v: float, start: int, length: int):
    def droop(cycle: int) -> float:
        if cycle < start or cycle >= start + length:
            return 0.0
        return depth_v * 0.5 * (1.0 - math.cos(2.0 * math.pi * (cycle - start) / length))
    return droop


@pytest.mark.parametrize("length", [40, 200])
def test_rail_droop_below_headroom(length):
    """A rail droop smaller than the headroom: the regulating core falls less than a bypassed one."""
    trim = 5
    rail = vid_volts(VID_E)
    reference = vid_volts(VID_E - trim)
    droop = raised_cosine(0.015, 100, length)
    regulating = regulator()
    loop, _ = settle(regulating, rail, reference, 3, DIVIDER)
    bypassed = regulator()
    bypassed.supply_v = bypassed.static_supply(rail, LEGS, bypassed.load_siemens(3, DIVIDER))
    start_regulating, start_bypassed = regulating.supply_v, bypassed.supply_v
    deepest = [0.0, 0.0]
    for cycle in range(100 + length + 200):
        rail_now = rail - droop(cycle)
        supply = regulating.step(rail_now, loop.count, 3, DIVIDER)
        loop.step(comparator_code(supply.supply_v, reference))
        other = bypassed.step(rail_now, LEGS, 3, DIVIDER)
        deepest = [max(deepest[0], start_regulating - supply.lowest_v), max(deepest[1], start_bypassed - other.lowest_v)]
    print(f"ldo plant: 15 mV rail droop over {length} cycles, regulating u {trim} falls {1e3 * deepest[0]:.2f} mV, "
          f"bypassed {1e3 * deepest[1]:.2f} mV")
    assert deepest[0] < deepest[1]


def test_core_margin_reads_own_supply():
    """Each core's monitors follow its own supply and spread, and the cluster model is unchanged at zero spread."""
    from pmc_model.sequencer import make_row

    tables = {c: [make_row(40 + 3 * e, 8 + 7 * e, 0) for e in range(32)] for c in range(8)}
    flat = MarginModel(tables)
    spread = MarginModel(tables, MarginSettings(core_spread=core_spread_steps()))
    rails = [100.0] * 8
    dividers = [148] * 8
    codes_flat, codes_cores = [0] * 128, [0] * 128
    flat.drive(3, codes_flat, rails, dividers)
    flat.drive_cores(3, codes_cores, [100.0] * 64, dividers)
    assert codes_flat == codes_cores
    spread.drive_cores(3, codes_cores, [100.0] * 64, dividers)
    for core in range(64):
        extra = round(core_spread_steps()[core % 8] * 4)
        for monitor in (2 * core, 2 * core + 1):
            assert codes_cores[monitor] == min(255, codes_flat[monitor] + extra)
    # one core a step lower moves only its own two monitors, by four codes
    supplies = [100.0] * 64
    supplies[9] = 99.0
    lowered = [0] * 128
    spread.drive_cores(3, lowered, supplies, dividers)
    moved = [m for m in range(128) if lowered[m] != codes_cores[m]]
    assert moved == [18, 19] and all(codes_cores[m] - lowered[m] == 4 for m in moved)


def test_rail_plant_takes_core_current():
    """The sum of the idle core currents is the idle current of the rail plant, so the droop reads zero."""
    rails = RailPlant()
    core = CoreRegulator(0.80, DIVIDER)
    supply = core.static_supply(0.80, LEGS, core.load_siemens(0, DIVIDER))
    amps = 8 * core.load_siemens(0, DIVIDER) * supply
    assert abs(amps - 6.0) < 0.05
    assert abs(rails.step(0, 6.0)) < 1e-9
    fl = FastLoop()
    assert fl.step(FAR_BELOW) == LEGS
