# =============================================================================
# test_sbx.py : pytest entry for the socket budget exchange unit bench
# =============================================================================

from __future__ import annotations

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE))

from common.runner import run_cocotb  # noqa: E402
from sbx_scenarios import SETUPS  # noqa: E402


@pytest.mark.parametrize("testcase", list(SETUPS))
def test_sbx(testcase: str) -> None:
    ran = run_cocotb(
        toplevel="pmc_sbx_tb",
        filelist="dv/unit/sbx/sbx.f",
        test_module=HERE / "sbx_tests.py",
        testcase=testcase,
        build_name="unit_sbx",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parents[1] / "model")] + sys.path)},
    )
    assert ran == 1
