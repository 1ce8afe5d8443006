# =============================================================================
# test_top_estimator.py : telemetry and estimator tests on pmc_top
# =============================================================================

from __future__ import annotations

import ast
import sys
from pathlib import Path

import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO_ROOT / "dv" / "common"))

import runner  # noqa: E402

TOP_FILELIST = "rtl/pmc_top.f"
TEST_MODULE = Path(__file__).with_name("top_estimator_tests.py")
BUILD_NAME = "top_estimator"


def cocotb_tests(prefix: str) -> list[str]:
    """Names of the @cocotb.test() coroutines, read without importing cocotb."""
    names = []
    for node in ast.parse(TEST_MODULE.read_text()).body:
        if isinstance(node, ast.AsyncFunctionDef) and node.name.startswith(prefix):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if isinstance(target, ast.Attribute) and target.attr == "test":
                    names.append(node.name)
    return names


def run(testcase: str) -> None:
    ran = runner.run_cocotb(
        toplevel="pmc_top",
        filelist=TOP_FILELIST,
        test_module=TEST_MODULE,
        testcase=testcase,
        build_name=BUILD_NAME,
    )
    assert ran == 1


@pytest.mark.parametrize("testcase", cocotb_tests("estimator_"))
def test_top_estimator(testcase):
    run(testcase)


LDO_MODULE = Path(__file__).with_name("top_estimator_ldo_tests.py")


@pytest.mark.parametrize("testcase", ["estimator_ldo_charge_inside_intervals"])
def test_top_estimator_ldo(testcase):
    ran = runner.run_cocotb(toplevel="pmc_top", filelist=TOP_FILELIST, test_module=LDO_MODULE, testcase=testcase,
                            build_name=BUILD_NAME)
    assert ran == 1
