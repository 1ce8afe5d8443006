# =============================================================================
# test_lim.py : pytest entry for the limiter testbench
# =============================================================================

from __future__ import annotations

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import run_cocotb  # noqa: E402

# Two groups share one build, because the limiter's build dominates its run time
TESTS = [
    "averages_and_current",
    "longest_window_moves",
    "longest_window_against_float",
    "loops_and_select",
    "tie_priority",
    "slow_loop_recovers",
    "tenfold_steps",
]
EVENT_TESTS = [
    "alert_timing_and_clamp",
    "alert_pin_latency",
    "alert_with_tick_issue",
    "enable_and_reset",
    "alert_before_first_pass",
    "forecast_and_bind",
    "current_hold",
    "current_hold_through_alert",
    "float_model_agreement",
]


def run_group(tests: list[str]) -> None:
    ran = run_cocotb(
        toplevel="pmc_lim",
        filelist="rtl/lim/pmc_lim.f",
        test_module=HERE / "lim_tests.py",
        testcase=tests,
        build_name="unit_lim",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path)},
    )
    assert ran == len(tests)


def test_lim() -> None:
    run_group(TESTS)


def test_lim_events() -> None:
    run_group(EVENT_TESTS)


def test_lim_chain() -> None:
    ran = run_cocotb(
        toplevel="pmc_lim_chain_tb",
        filelist="dv/unit/lim/chain.f",
        test_module=HERE / "lim_chain_tests.py",
        testcase="alert_every_phase",
        build_name="unit_lim_chain",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent / "bud")] + sys.path)},
    )
    assert ran == 1
