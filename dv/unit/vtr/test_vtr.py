# =============================================================================
# test_vtr.py : pytest entry for the trimming unit bench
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
    "random_decisions",
    "hunting_band",
    "backoff_walk_and_clear",
    "memory_step_conditions",
    "memory_step_restarts_window",
    "memory_step_at_window_end",
    "memory_step_backoff_clear",
    "memory_climb",
    "random_memory_steps",
    "transfer_conditions",
    "transfer_same_cycle",
    "random_transfers",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_vtr(testcase: str) -> None:
    ran = run_cocotb(
        toplevel="pmc_vtr",
        filelist="dv/unit/vtr/vtr.f",
        test_module=HERE / "vtr_tests.py",
        testcase=testcase,
        build_name="unit_vtr",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path)},
    )
    assert ran == 1
