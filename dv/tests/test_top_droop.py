# =============================================================================
# test_top_droop.py : droop path tests at the top level
# =============================================================================

from __future__ import annotations

import ast
import re
import sys
from pathlib import Path

import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO_ROOT / "dv" / "common"))

import runner  # noqa: E402

TOP_FILELIST = "rtl/pmc_top.f"
TEST_MODULE = Path(__file__).with_name("top_droop_tests.py")
BUILD_NAME = "top_droop"
TARGET_LATENCY = 3
TARGET_LINE = re.compile(r"^target1: worst latency (\d+) cycles over (\d+) droops \(make test\)$")


def cocotb_tests() -> list[str]:
    """Names of the @cocotb.test() coroutines, read without importing cocotb."""
    tree = ast.parse(TEST_MODULE.read_text())
    names = []
    for node in tree.body:
        if isinstance(node, ast.AsyncFunctionDef):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if isinstance(target, ast.Attribute) and target.attr == "test":
                    names.append(node.name)
    return names


@pytest.mark.parametrize("testcase", cocotb_tests())
def test_top_droop(testcase):
    target_file = runner.BUILD_ROOT / BUILD_NAME / f"target1_{testcase}.txt"
    target_file.parent.mkdir(parents=True, exist_ok=True)
    target_file.unlink(missing_ok=True)

    ran = runner.run_cocotb(
        toplevel="pmc_top",
        filelist=TOP_FILELIST,
        test_module=TEST_MODULE,
        testcase=testcase,
        build_name=BUILD_NAME,
        extra_env={"PMC_TARGET1_FILE": str(target_file)},
    )
    assert ran == 1

    # the storm reports target 1; a missing or unparsed line fails
    if testcase == "droop_storm":
        lines = target_file.read_text().splitlines() if target_file.is_file() else []
        matches = [TARGET_LINE.match(line) for line in lines]
        assert lines and all(matches), f"target 1 line missing or unparsed: {lines}"
        for line in lines:
            print(line)
        worst = max(int(match.group(1)) for match in matches)
        assert worst <= TARGET_LATENCY, f"target 1 missed: {lines}"
