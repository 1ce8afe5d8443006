# =============================================================================
# test_droop.py : pytest entry for the droop pair testbench
# =============================================================================

from __future__ import annotations

import json
import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import BUILD_ROOT, run_cocotb  # noqa: E402

BUILD_NAME = "unit_droop"

TESTS = [
    "threshold_exact",
    "saturating_offsets",
    "emergency_on_dwell_expiry",
    "escalation_saturates",
    "all_clusters_at_once",
    "divider_fallback",
    "minima_and_clear",
    "droop_storms",
    "predictor_three_edges",
    "predictor_merge_cases",
    "emergency_load",
    "predictor_storms",
    "throttle_release_steps",
    "emergency_on_throttle_step",
    "warning_during_throttle_steps",
    "writes_during_release",
    "throttle_step_zero",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_droop(testcase: str) -> None:
    result_dir = BUILD_ROOT / BUILD_NAME
    result_dir.mkdir(parents=True, exist_ok=True)
    ran = run_cocotb(
        toplevel="pmc_droop_tb",
        filelist="dv/unit/droop/droop.f",
        test_module=HERE / "droop_tests.py",
        testcase=testcase,
        build_name=BUILD_NAME,
        extra_env={"PMC_RESULT_DIR": str(result_dir), "PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path)},
    )
    assert ran == 1

    if testcase == "droop_storms":
        result = json.loads((result_dir / "target1.json").read_text())
        assert result["max_latency_cycles"] <= result["limit_cycles"]
        print(f"target 1: maximum droop latency {result['max_latency_cycles']} cycles "
              f"over {result['fresh_crossings']} fresh crossings")
