# =============================================================================
# test_lim_hold.py : pytest entry for the current hold tests
# =============================================================================

from __future__ import annotations

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import run_cocotb  # noqa: E402


def test_lim_hold() -> None:
    ran = run_cocotb(
        toplevel="pmc_lim",
        filelist="rtl/lim/pmc_lim.f",
        test_module=HERE / "lim_hold_tests.py",
        testcase="hold_with_alert_in_issue_cycle",
        build_name="spec_lim_hold",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path)},
    )
    assert ran == 1
