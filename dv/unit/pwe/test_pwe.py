# =============================================================================
# test_pwe.py : pytest entry for the power estimator unit bench
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from runner import run_cocotb  # noqa: E402

HERE = Path(__file__).resolve().parent

TESTS = [
    "random_traffic",
    "copy_under_table_traffic",
    "interval_changes",
    "commit_at_every_phase",
    "enable_and_unknown_point",
    "reset_mid_traffic",
    "interval_with_one_move",
    "interval_with_several_moves",
    "timed_out_move",
    "length_changes_with_moves",
    "accuracy",
    "regulating_random_traffic",
    "regulating_every_mix",
    "regulating_changes_within_interval",
    "bypassed_matches_released",
    "regulating_accuracy",
    "charge_within_interval",
    "constant_charge_matches_sample",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_pwe(testcase):
    run_cocotb(
        toplevel="pmc_pwe",
        filelist="rtl/pwe/pmc_pwe.f",
        test_module=HERE / "pwe_tests.py",
        testcase=testcase,
        build_name="unit_pwe",
    )


def test_evt_pwe_chain():
    run_cocotb(
        toplevel="pmc_evt_pwe_tb",
        filelist="dv/unit/pwe/chain.f",
        test_module=HERE / "pwe_chain_tests.py",
        build_name="unit_pwe_chain",
    )
