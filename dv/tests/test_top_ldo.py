# =============================================================================
# test_top_ldo.py : per-core LDO control tests at the top level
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
TEST_MODULE = Path(__file__).with_name("top_ldo_tests.py")
BUILD_NAME = "top_ldo"
MIN_EMERGENCIES = 200
LATENCY_BOUND = 2

FIGURE_LINE = re.compile(r"^ldo [a-z0-9 -]+: .+$")
LATENCY_LINE = re.compile(r"^ldo emergency latency: worst (-?\d+) edges over (\d+) emergencies on regulating cores, "
                          r"(\d+) in total")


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


def figures_file(testcase: str) -> Path:
    return runner.BUILD_ROOT / BUILD_NAME / f"ldo_figures_{testcase}.txt"


@pytest.mark.parametrize("testcase", cocotb_tests())
def test_top_ldo(testcase):
    path = figures_file(testcase)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.unlink(missing_ok=True)

    ran = runner.run_cocotb(
        toplevel="pmc_top",
        filelist=TOP_FILELIST,
        test_module=TEST_MODULE,
        testcase=testcase,
        build_name=BUILD_NAME,
        extra_env={"PMC_LDO_FIGURES_FILE": str(path)},
    )
    assert ran == 1

    # every test reports its figures; a missing or unparsed line fails
    lines = path.read_text().splitlines() if path.is_file() else []
    assert lines, f"{testcase} reported no figures"
    for line in lines:
        print(line)
        assert FIGURE_LINE.match(line), f"unparsed figure line: {line}"

    if testcase == "emergency_latency":
        matches = [LATENCY_LINE.match(line) for line in lines]
        found = [match for match in matches if match]
        assert len(found) == 1, f"latency line missing: {lines}"
        worst, regulating, total = (int(value) for value in found[0].groups())
        assert regulating >= MIN_EMERGENCIES, f"too few emergencies on regulating cores: {lines}"
        assert 0 < worst <= LATENCY_BOUND, f"emergency latency outside 1 to {LATENCY_BOUND} edges: {lines}"
        assert total >= regulating
