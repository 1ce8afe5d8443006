# =============================================================================
# test_droop_model.py : droop response model against the stated release rules
# =============================================================================

from __future__ import annotations

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from pmc_model.droop import HOLD, IDLE, MONITORS, RELEASE, DroopPathModel  # noqa: E402

EMERGENCY = 100
WARNING = 150
LOW_CODE = 20
WARNING_CODE = 120


def path(**settings: int) -> DroopPathModel:
    """Cluster 0 with its thresholds and the given droop registers."""
    model = DroopPathModel()
    model.set_register("CPM_THRESHOLD[0]", (EMERGENCY << 8) | WARNING)
    for name, value in settings.items():
        model.set_register(f"DRP_{name.upper()}", value)
    return model


def run(model: DroopPathModel, cycles: int, low=(), warned=(), writes=None) -> list[tuple]:
    """One row per cycle of cluster 0: (state, level, eased, skip, throttle of core 0, of core 1).

    low and warned are the cycles in which the pins of monitor 0 (core 0)
    and monitor 2 (core 1) carry a code at emergency and at warning. writes
    maps a cycle to register writes that the unit sees in that cycle.
    """
    trace = []
    writes = writes or {}
    for t in range(cycles):
        for name, value in writes.get(t, ()):
            model.set_register(name, value)
        cluster = model.response.clusters[0]
        throttle = model.response.throttle
        trace.append((cluster.state, cluster.level, cluster.eased, cluster.skip, throttle[0], throttle[1]))
        codes = [255] * MONITORS
        if t in low:
            codes[0] = LOW_CODE
        if t in warned:
            codes[2] = WARNING_CODE
        model.step(codes)
    return trace


def segments(trace: list[tuple]) -> list[tuple[int, int, int]]:
    """(skip, throttle of core 0, cycles) of every run of equal outputs."""
    runs: list[list[int]] = []
    for row in trace:
        pair = [row[3], row[4]]
        if runs and runs[-1][:2] == pair:
            runs[-1][2] += 1
        else:
            runs.append(pair + [1])
    return [tuple(item) for item in runs]


# =============================================================================
# Release staircase
# =============================================================================


def test_reset_settings_ease_the_throttle_over_four_steps():
    """LEVEL 8, STEP 1, DWELL 16, throttle 4 and TSTEP 1: 4 to 0 while the skip falls 8 to 4."""
    model = path()
    trace = run(model, 400, low={0})
    steps = segments(trace)
    assert [(skip, throttle) for skip, throttle, _ in steps] == [
        (0, 0), (8, 4), (7, 3), (6, 2), (5, 1), (4, 0), (3, 0), (2, 0), (1, 0), (0, 0)]
    # two edges to the skip ratio, the hold and first dwell, then one step every DWELL cycles
    assert steps[0][2] == 3
    assert steps[1][2] == 64 + 16
    assert all(cycles == 16 for _, _, cycles in steps[2:-1])
    assert trace[-1][0] == IDLE and trace[-1][2] == 0
    assert model.response.counts["throttle_step"] == 4 and model.response.counts["idle_from_throttle"] == 0


def test_throttle_step_zero_is_the_old_release():
    model = path(throttle_step=0)
    steps = segments(run(model, 400, low={0}))
    assert [(skip, throttle) for skip, throttle, _ in steps] == [
        (0, 0), (8, 4), (7, 4), (6, 4), (5, 4), (4, 4), (3, 4), (2, 4), (1, 4), (0, 0)]
    assert model.response.counts["throttle_step"] == 0


@pytest.mark.parametrize("throttle_step, expected", [
    (2, [4, 2, 0, 0]),
    (3, [4, 1, 0, 0]),
    (7, [4, 0, 0, 0]),
])
def test_throttle_steps_saturate(throttle_step, expected):
    model = path(throttle_step=throttle_step, hold=2, dwell=3)
    trace = run(model, 80, low={0})
    throttles = [throttle for _, throttle, _ in segments(trace)]
    assert throttles[1:5] == expected[:len(throttles[1:5])]
    assert max(row[2] for row in trace) <= 7


def test_level_zero_stays_in_release_until_the_throttle_is_zero():
    model = path(level=0, throttle=0x23, hold=2, dwell=4)
    trace = run(model, 60, low={0})
    assert [(skip, throttle) for skip, throttle, _ in segments(trace)] == [(0, 0), (0, 3), (0, 2), (0, 1), (0, 0)]
    assert [row[0] for row in trace].count(RELEASE) == 3 * 4
    assert model.response.counts["idle_from_throttle"] == 1

    model = path(level=0, throttle=0x23, hold=2, dwell=4, throttle_step=0)
    trace = run(model, 60, low={0})
    assert [(skip, throttle) for skip, throttle, _ in segments(trace)] == [(0, 0), (0, 3), (0, 0)]
    assert model.response.counts["idle_from_throttle"] == 0


def test_step_zero_keeps_the_level_while_the_throttle_eases():
    model = path(release=0, hold=2, dwell=3, throttle_step=5)
    trace = run(model, 60, low={0})
    assert trace[-1][0] == RELEASE and trace[-1][1] == 8 and trace[-1][2] == 7
    assert trace[-1][3:] == (8, 0, 0)


def test_lower_emergency_throttle_ends_the_release_with_the_level():
    """An emergency throttle written below the eased count leaves a droop throttle of 0."""
    model = path(level=3, hold=2, dwell=4)
    trace = run(model, 24, low={0}, writes={14: [("DRP_THROTTLE", 0x21)]})
    # hold from cycle 3, release from 5, steps in cycles 8, 12 and 16; the write is seen in cycle 14
    assert [row[4] for row in trace[8:19]] == [4, 3, 3, 3, 3, 2, 2, 0, 0, 0, 0]
    assert [row[3] for row in trace[8:19]] == [3, 2, 2, 2, 2, 1, 1, 1, 1, 0, 0]
    assert trace[16][0] == RELEASE and trace[17][0] == IDLE


# =============================================================================
# Emergency at a step, warning floor and the hold under N
# =============================================================================


def test_emergency_at_a_throttle_step_blocks_it_and_escalates():
    model = path(hold=2, dwell=4, escalate=2)
    reference = run(path(hold=2, dwell=4, escalate=2), 40, low={0})
    step = next(t for t in range(1, 40) if reference[t][4] < reference[t - 1][4])
    # a code at emergency in the input flop in the step cycle, so driven one cycle before
    trace = run(model, 40, low={0, step - 2})
    assert trace[step][4] == reference[step - 1][4] and trace[step][2] == reference[step - 1][2]
    assert trace[step + 1][0] == HOLD and trace[step + 1][2] == 0
    assert trace[step + 1][3] == min(15, 8 + 2) and trace[step + 1][4] == 4
    assert model.response.counts["throttle_blocked"] == 1


def test_warned_core_keeps_the_warning_throttle_in_hold_and_release():
    model = path(throttle=0x62, hold=6, dwell=4)
    trace = run(model, 40, low={0}, warned=set(range(4, 30)))
    # the emergency code also warns core 0 in cycle 2; core 1 is warned from cycle 6
    assert [row[0] for row in trace[3:9]] == [HOLD] * 6 and trace[9][0] == RELEASE
    assert trace[3][4] == 6 and all(row[4] == 2 for row in trace[4:9])
    assert all(row[5] == 6 for row in trace[7:32])
    assert [row[4] for row in trace[9:24]] == [2] * 4 + [1] * 4 + [0] * 4 + [0] * 3
    assert model.response.counts["warning_in_release"] > 0


def test_throttle_holds_while_the_compare_is_set():
    """A lower throttle written, and a warning that falls, while N is high leave the outputs."""
    model = path(throttle=0x64, hold=2, dwell=4)
    trace = run(model, 24, low=set(range(12)), warned=set(range(6)), writes={8: [("DRP_THROTTLE", 0x01)]})
    # N is high in cycles 1 to 12, so the throttles first fall at the edge that ends cycle 13
    assert all(row[4] == 6 and row[5] == 6 for row in trace[4:14])
    assert trace[14][4] == 1 and trace[14][5] == 1
    assert model.response.counts["throttle_held"] > 0

    # the same without N: the throttles follow the write and the warning at once
    model = path(throttle=0x64, hold=40, dwell=4)
    trace = run(model, 24, low={0}, warned=set(range(6)), writes={8: [("DRP_THROTTLE", 0x01)]})
    assert trace[8][5] == 6 and trace[9][4] == 1 and trace[9][5] == 1
    assert model.response.counts["throttle_held"] == 0


def test_inert_settings_match_the_released_model():
    """The released model differs only in the emergency load, so both follow TSTEP alike."""
    merged, released = path(throttle_step=3), DroopPathModel(released=True)
    released.set_register("CPM_THRESHOLD[0]", (EMERGENCY << 8) | WARNING)
    released.set_register("DRP_THROTTLE_STEP", 3)
    for t in range(300):
        codes = [255] * MONITORS
        if t % 97 in (0, 1):
            codes[0] = LOW_CODE
        merged.step(codes)
        released.step(codes)
        assert merged.throttle == released.throttle and merged.skip_ratio == released.skip_ratio
