# =============================================================================
# test_ldo.py : pytest entry for the LDO control unit bench
# =============================================================================

from __future__ import annotations

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import run_cocotb  # noqa: E402

TESTS = [
    "zone_steps",
    "single_steps",
    "non_thermometer_every_mode",
    "emergency_two_edges",
    "ramp_out",
    "window_rise_blocking",
    "window_fall",
    "rail_falls",
    "hold_mask_limit",
    "transfers_and_counts",
    "reset_while_regulating",
    "boost_from_hints",
    "random_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_ldo(testcase: str) -> None:
    ran = run_cocotb(
        toplevel="pmc_ldo",
        filelist="dv/unit/ldo/ldo.f",
        test_module=HERE / "ldo_tests.py",
        testcase=testcase,
        build_name="unit_ldo",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path)},
    )
    assert ran == 1
