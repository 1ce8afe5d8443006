# =============================================================================
# test_target3.py : pytest entry for the unit-level loop behaviour target
# =============================================================================

"""Unit-level target 3.

make test runs the short set: the float loops at 5 % and 100 %, the float
no-ratchet run at dead times of one to four intervals, and the RTL at the
100 % point for one PL1 window from enable followed by an idle and a burst
phase, judged on PL2 overshoot only. make
target3 (TARGET3_FULL=1) runs the full set: the float loops and the RTL held
limits at every point with six PL1 windows of settling and all activity
phases, and the tenfold steps.
"""

from __future__ import annotations

import json
import os
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
DV = HERE.parent
sys.path.insert(0, str(DV))

from common.runner import BUILD_ROOT, run_cocotb  # noqa: E402

BUILD = "loops_target3"
FULL = bool(os.environ.get("TARGET3_FULL"))
# The simulator's Python path is built from sys.path
for directory in (HERE, DV / "unit" / "lim", DV / "unit" / "bud"):
    if str(directory) not in sys.path:
        sys.path.insert(0, str(directory))


def run(testcase: str, points: str | None = None) -> dict:
    # one file per process, so two runs of the same case never mix their records
    results = BUILD_ROOT / BUILD / f"{testcase}_{os.getpid()}.json"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    env = {"TARGET3_RESULTS": str(results)}
    if points:
        env["TARGET3_POINTS"] = points
    try:
        run_cocotb(toplevel="pmc_lim_chain_tb", filelist="dv/unit/lim/chain.f",
                   test_module=HERE / "target3_tests.py", testcase=testcase, build_name=BUILD,
                   extra_env=env)
    finally:
        if results.is_file():
            for record in json.loads(results.read_text()).values():
                print(record["line"])
    return json.loads(results.read_text())


def selected_points() -> str:
    """Every point under make target3, the two end points under make test."""
    return os.environ.get("TARGET3_POINTS", "5,10,25,50,75,100" if FULL else "5,100")


def test_target3_float_loops() -> None:
    """The same runs with the float64 limiter in place of the RTL."""
    import scenario

    lines = []
    for point in selected_points().split(","):
        percent = float(point)
        phases = scenario.schedule()
        trace = scenario.run_float(percent, seed=1000 + int(percent), levels=phases).trace
        result = scenario.measure(percent, trace, phases=phases)
        lines.append(result.line().replace("(unit level)", "(unit level, float)"))
        print(lines[-1])
        assert result.met, lines[-1]


def test_target3_float_no_ratchet() -> None:
    """Interval power alternating 1.2 and 0.8 times its mean with PL1 = PL2 = 100 W.

    A PL2 term on one interval's power alone pulls the budget down on every
    peak through the min-select, and with an odd dead time a proportional
    term on the forecast swings the budget from the minimum to 1.6 times the
    limit. The long window must settle within 1 % and the budget stay within
    10 % of the limit at every dead time from one to four intervals.
    """
    import scenario

    limits = [100.0, 100.0]
    for dead_time in (1, 2, 3, 4):
        tick = scenario.float_limiter(limits)
        budgets = [scenario.MAX_BUDGET_W] * dead_time
        power = []
        for k in range(scenario.SETTLE + scenario.MEASURE):
            power.append(budgets[-dead_time] * (1.2 if k % 2 else 0.8))
            estimate = scenario.Estimate(power[-1], np.zeros(scenario.DOMAINS), np.zeros(scenario.DOMAINS), 50.0)
            budgets.append(tick(estimate))
        long_window = scenario.plant.ewma(np.array(power), scenario.code_value(scenario.PL1_ALPHA))
        settled = long_window[scenario.SETTLE:]
        error = 100.0 * (settled.mean() - limits[0]) / limits[0]
        swing = np.array(budgets[-scenario.MEASURE:])
        print(f"target3 (unit level, float): alternating 1.2 and 0.8 at PL1 = PL2 = 100 W, dead time "
              f"{dead_time}, long window {settled.mean():.2f} W ({error:+.2f} %), budget {swing.min():.2f} "
              f"to {swing.max():.2f} W")
        assert abs(error) <= scenario.TARGET_PL1_PERCENT
        assert swing.min() >= 0.9 * limits[0] and swing.max() <= 1.1 * limits[0], f"dead time {dead_time}"


def test_target3_held_limits() -> None:
    if FULL:
        points = selected_points()
        records = run("held_limits", points)
    else:
        points = os.environ.get("TARGET3_POINTS", "100")
        records = run("held_short", points)
    assert len(records) == len(points.split(","))
    assert all(record["met"] for record in records.values())


if FULL:
    def test_target3_tenfold_steps() -> None:
        records = run("tenfold_steps")
        assert len(records) == 2
        assert all(record["met"] for record in records.values())
