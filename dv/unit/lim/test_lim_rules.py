# =============================================================================
# test_lim_rules.py : pytest entry for the limit loop rule tests
# =============================================================================

from __future__ import annotations

import ast
import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from common.runner import run_cocotb  # noqa: E402

TEST_MODULE = HERE / "lim_rule_tests.py"


def cocotb_tests() -> list[str]:
    """Names of the @cocotb.test() coroutines, read without importing cocotb."""
    names = []
    for node in ast.parse(TEST_MODULE.read_text()).body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if isinstance(target, ast.Attribute) and target.attr == "test":
                    names.append(node.name)
    return names


@pytest.mark.parametrize("testcase", cocotb_tests())
def test_lim_rules(testcase: str) -> None:
    ran = run_cocotb(
        toplevel="pmc_lim",
        filelist="rtl/lim/pmc_lim.f",
        test_module=TEST_MODULE,
        testcase=testcase,
        build_name="lim_rules",
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path)},
    )
    assert ran == 1
