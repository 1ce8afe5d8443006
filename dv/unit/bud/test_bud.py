# =============================================================================
# test_bud.py : pytest entry for the allocator testbench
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
    "grants_before_commit",
    "water_fill_passes",
    "commit_rules",
    "floors_and_budget",
    "abort_and_commit_in_flight",
    "tick_and_alert_crossing",
    "random_traffic_with_resets",
    "alert_before_first_publication",
]


@pytest.mark.parametrize("domains", [9, 2])
@pytest.mark.parametrize("testcase", TESTS)
def test_bud(testcase: str, domains: int) -> None:
    ran = run_cocotb(
        toplevel="pmc_bud",
        filelist="rtl/bud/pmc_bud.f",
        test_module=HERE / "bud_tests.py",
        testcase=testcase,
        parameters={"NumDomains": domains},
        build_name=f"unit_bud_{domains}",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path)},
    )
    assert ran == 1
