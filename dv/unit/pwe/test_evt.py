# =============================================================================
# test_evt.py : pytest entry for the telemetry ingest bench
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from runner import run_cocotb  # noqa: E402

HERE = Path(__file__).resolve().parent

TESTS = [
    "random_stream",
    "backpressure",
    "reset_mid_stream",
    "silent_core",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_evt(testcase):
    run_cocotb(
        toplevel="pmc_evt",
        filelist="rtl/evt/pmc_evt.f",
        test_module=HERE / "evt_tests.py",
        testcase=testcase,
        build_name="unit_pwe_evt",
    )
