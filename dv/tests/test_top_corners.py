# =============================================================================
# test_top_corners.py : timer, handshake and counter corners on pmc_top
# =============================================================================

from __future__ import annotations

import ast
import os
import sys
from pathlib import Path

import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO_ROOT / "dv" / "common"))

import runner  # noqa: E402

TOP_FILELIST = "rtl/pmc_top.f"
TEST_MODULE = Path(__file__).with_name("top_corners_tests.py")
BUILD_NAME = "top_corners"

# 2^24 cycles of pmc_top take about an hour, so this one runs on request only
FULL_COUNT = "corners_divider_timeout_full_count"
FULL = os.environ.get("TIMEOUT_FULL") == "1"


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


def cases() -> list:
    marks = pytest.mark.skipif(not FULL, reason="simulates 2^24 cycles (about an hour); run with TIMEOUT_FULL=1")
    return [pytest.param(name, marks=marks) if name == FULL_COUNT else name for name in cocotb_tests()]


@pytest.mark.parametrize("testcase", cases())
def test_top_corners(testcase):
    ran = runner.run_cocotb(
        toplevel="pmc_top",
        filelist=TOP_FILELIST,
        test_module=TEST_MODULE,
        testcase=testcase,
        build_name=BUILD_NAME,
    )
    assert ran == 1
