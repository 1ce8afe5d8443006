# =============================================================================
# test_top_ldo_loop.py : LDO plant closed through pmc_top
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
TEST_MODULE = Path(__file__).with_name("top_ldo_loop_tests.py")
BUILD_NAME = "top_ldo_loop"

NUMBER = r"[-+]?\d+(?:\.\d+)?"
LINES = {
    "band_and_load_step": re.compile(
        rf"^ldo (convergence: idle cluster \d core \d+ u \d+ predicted \d+ mode \w+ count \d+"
        rf"|band: cluster \d (core \d+ u \d+ in band \d+ of \d+ cycles, supply {NUMBER} to {NUMBER} V, deepest "
        rf"{NUMBER} mV below the reference|LDO_DROPOUT \d+ to \d+)"
        rf"|step: cluster \d core \d+ u \d+ idle count \d+ undershoot {NUMBER} mV of bound {NUMBER} mV .+)$"),
    "rail_droop_within_headroom": re.compile(
        rf"^ldo (convergence: droop cluster \d core \d+ u \d+ predicted \d+ mode \w+ count \d+"
        rf"|droop: cluster \d {NUMBER} mV rail droop over \d+ cycles, regulating core \d+ u \d+ falls {NUMBER} mV, "
        rf"bypassed core \d+ falls {NUMBER} mV)$"),
    "converge_and_transfer": re.compile(
        r"^ldo transfer: cluster \d (t \d+ predicted \d+, LDO counts .+, VTR counts .+"
        r"|core \d+ u \d+ predicted \d+ \(depth \d+\) mode \w+ count \d+)$"),
    "power_ldo_off_and_on": re.compile(
        rf"^ldo (convergence: power cluster \d core \d+ u \d+ predicted \d+ mode \w+ count \d+"
        rf"|power: cluster \d entry \d+ VID \d+ LDO off {NUMBER} W \(model {NUMBER} W\), on with u \[[\d, ]+\] "
        rf"charges \[[\d, ]+\] {NUMBER} W \(model {NUMBER} W\), ratio {NUMBER})$"),
}
# each test reports at least these kinds of line
REQUIRED = {
    "band_and_load_step": ("ldo convergence:", "ldo band: cluster 0 core", "ldo band: cluster 0 LDO_DROPOUT",
                           "ldo step:"),
    "rail_droop_within_headroom": ("ldo convergence:", "ldo droop:"),
    "converge_and_transfer": ("ldo transfer: cluster 0 t", "ldo transfer: cluster 0 core"),
    "power_ldo_off_and_on": ("ldo convergence: power", "ldo power:"),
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
    return runner.BUILD_ROOT / BUILD_NAME / f"ldo_figures_{testcase}.txt"


@pytest.mark.parametrize("testcase", cocotb_tests())
def test_top_ldo_loop(testcase):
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
            extra_env={"PMC_VTR_FIGURES_FILE": str(path)},
        )
    finally:
        for line in path.read_text().splitlines() if path.is_file() else []:
            print(line)
    assert ran == 1

    lines = path.read_text().splitlines() if path.is_file() else []
    assert lines, f"{testcase} reported no figures"
    for line in lines:
        assert LINES[testcase].match(line), f"unparsed figure line: {line}"
    for prefix in REQUIRED[testcase]:
        assert any(line.startswith(prefix) for line in lines), f"no '{prefix}' line in {lines}"
