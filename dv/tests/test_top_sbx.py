# =============================================================================
# test_top_sbx.py : socket budget exchange tests at the top level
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
TEST_MODULE = Path(__file__).with_name("top_sbx_tests.py")
BUILD_NAME = "top"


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
    return runner.BUILD_ROOT / BUILD_NAME / f"sbx_figures_{testcase}.txt"


@pytest.mark.parametrize("testcase", cocotb_tests())
def test_top_sbx(testcase):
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
            extra_env={"PMC_SBX_FIGURES_FILE": str(path),
                       "PMC_SBX_DUMP": str(path.with_suffix(".dump"))},
        )
    finally:
        for line in path.read_text().splitlines() if path.is_file() else []:
            print(line)
    assert ran == 1

    lines = path.read_text().splitlines() if path.is_file() else []
    assert any(line.startswith("sbx checks:") for line in lines), f"{testcase} reported no checks: {lines}"
