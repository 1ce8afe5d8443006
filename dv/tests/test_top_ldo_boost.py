# =============================================================================
# test_top_ldo_boost.py : LDO boost tests at the top level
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
TEST_MODULE = Path(__file__).with_name("top_ldo_boost_tests.py")
BUILD_NAME = "top"

NUMBER = r"[-+]?\d+(?:\.\d+)?"
FIGURE_LINE = re.compile(r"^ldo [a-z0-9 -]+: .+$")
STEP_LINE = re.compile(rf"^ldo boost step: (on|off) cluster \d core \d+ u \d+ idle count \d+ undershoot "
                       rf"({NUMBER}) mV of bound ({NUMBER}) mV")
# each test reports at least these kinds of line
REQUIRED = {
    "boost_load_step": ("ldo boost step: on", "ldo boost step: off", "ldo checks:"),
    "boost_in_motion": ("ldo boost motion:", "ldo checks:"),
    "boost_settings": ("ldo boost settings:", "ldo checks:"),
    "boost_registers": ("ldo boost registers:", "ldo checks:"),
    "boost_disabled_released": ("ldo boost disabled:", "ldo checks:"),
}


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
    return runner.BUILD_ROOT / BUILD_NAME / f"ldo_boost_figures_{testcase}.txt"


@pytest.mark.parametrize("testcase", cocotb_tests())
def test_top_ldo_boost(testcase):
    path = figures_file(testcase)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.unlink(missing_ok=True)

    # the figures are printed even when the run fails, so a failing case shows what it saw
    try:
        ran = runner.run_cocotb(
            toplevel="pmc_top",
            filelist=TOP_FILELIST,
            test_module=TEST_MODULE,
            testcase=testcase,
            build_name=BUILD_NAME,
            extra_env={"PMC_LDO_FIGURES_FILE": str(path)},
        )
    finally:
        for line in path.read_text().splitlines() if path.is_file() else []:
            print(line)
    assert ran == 1

    lines = path.read_text().splitlines() if path.is_file() else []
    assert lines, f"{testcase} reported no figures"
    for line in lines:
        assert FIGURE_LINE.match(line), f"unparsed figure line: {line}"
    for prefix in REQUIRED[testcase]:
        assert any(line.startswith(prefix) for line in lines), f"no '{prefix}' line in {lines}"

    if testcase == "boost_load_step":
        steps = [STEP_LINE.match(line) for line in lines if line.startswith("ldo boost step:")]
        assert len(steps) == 2 and all(steps), f"unparsed step lines: {lines}"
        for match in steps:
            assert float(match.group(2)) <= float(match.group(3)) + 1e-3, match.group(0)
