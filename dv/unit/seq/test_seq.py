# =============================================================================
# test_seq.py : pytest entry for the sequencer unit bench
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from runner import run_cocotb  # noqa: E402

HERE = Path(__file__).resolve().parent

TESTS = [
    "selection_and_demand",
    "first_transition_order",
    "ack_never_arrives",
    "late_ack_after_timeout",
    "ready_timeout",
    "lower_grant_during_raise",
    "commit_during_transition",
    "commit_changes_entry",
    "commit_fails_on_timeout",
    "reset_mid_transition",
    "divider_timeout",
    "table_readback_under_load",
    "ordinary_decrease_direct",
    "alert_drop_latency",
    "range_ends_during_moves",
    "range_ends_after_timeout",
    "hysteresis_example",
    "hysteresis_random",
    "trim_settled_down_up",
    "trim_slower_transition",
    "trim_faster_transition",
    "trim_backoff_drops_decrease",
    "trim_backoff_priority",
    "trim_rail_timeout_floor",
    "trim_divider_timeout",
    "trim_disable_mid_move",
    "trim_commit_untrimmed",
    "trim_force_from_queued",
    "trim_random",
    "memory_settled_writes",
    "memory_review_r29",
    "memory_forget_causes",
    "memory_raise_while_deeper",
    "memory_write_forget_same_cycle",
    "memory_within_limit",
    "memory_random",
    "ldo_raise_waits_bypass",
    "ldo_hold_causes",
    "ldo_bypass_random",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_seq(testcase):
    run_cocotb(
        toplevel="pmc_seq",
        filelist="rtl/seq/pmc_seq.f",
        test_module=HERE / "seq_tests.py",
        testcase=testcase,
        build_name="unit_seq",
    )


ACC_TESTS = [
    "counters_and_snapshot",
    "reset_mid_count",
]


@pytest.mark.parametrize("testcase", ACC_TESTS)
def test_acc(testcase):
    run_cocotb(
        toplevel="pmc_acc",
        filelist="rtl/acc/pmc_acc.f",
        test_module=HERE / "acc_tests.py",
        testcase=testcase,
        build_name="unit_seq_acc",
    )
