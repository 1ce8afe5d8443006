# =============================================================================
# test_pwe_port.py : pytest entry for the coefficient RAM port bounds
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from runner import run_cocotb  # noqa: E402

HERE = Path(__file__).resolve().parent

TESTS = [
    "table_answer_at_every_phase",
    "commit_answer_under_recommits",
    "copy_answer_bound_reached",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_pwe_port(testcase):
    run_cocotb(
        toplevel="pmc_pwe",
        filelist="rtl/pwe/pmc_pwe.f",
        test_module=HERE / "pwe_port_tests.py",
        testcase=testcase,
        build_name="spec_pwe_port",
    )
