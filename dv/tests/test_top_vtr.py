# =============================================================================
# test_top_vtr.py : closed-loop voltage trimming tests at the top level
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
TEST_MODULE = Path(__file__).with_name("top_vtr_tests.py")
BUILD_NAME = "top_vtr"
MIN_BACKOFFS = 100

# Back-off bound from the registered warning flag to the raised request on a
# free channel, in cycles, as the sequencer specification states it (w to w+3)
BACKOFF_BOUND = 3

LINES = {
    "converge_from_reset_and_trimmed": re.compile(
        r"^vtr convergence: .+ cluster \d t \d+ predicted \d+ from \d+, last move in counted window \d+ of bound "
        r"\d+, \d+ cycles of bound \d+$"),
    "temperature_rise_backs_off": re.compile(
        r"^vtr (convergence|temperature): .+$"),
    "persisting_warning_walks_to_table": re.compile(r"^vtr (convergence|warning walk): .+$"),
    "idle_to_full_steps": re.compile(r"^vtr (convergence|idle-to-full): .+$"),
    "backoff_latency": re.compile(r"^vtr backoff latency: .+$"),
    "power_trim_off_and_on": re.compile(r"^vtr (convergence|power): .+$"),
}
LATENCY_LINE = re.compile(r"^vtr backoff latency: channel (free|busy) worst (-?\d+) cycles over (\d+) back-offs")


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
    return runner.BUILD_ROOT / BUILD_NAME / f"vtr_figures_{testcase}.txt"


@pytest.mark.parametrize("testcase", cocotb_tests())
def test_top_vtr(testcase):
    path = figures_file(testcase)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.unlink(missing_ok=True)

    ran = runner.run_cocotb(
        toplevel="pmc_top",
        filelist=TOP_FILELIST,
        test_module=TEST_MODULE,
        testcase=testcase,
        build_name=BUILD_NAME,
        extra_env={"PMC_VTR_FIGURES_FILE": str(path)},
    )
    assert ran == 1

    # every test reports its figures; a missing or unparsed line fails
    lines = path.read_text().splitlines() if path.is_file() else []
    assert lines, f"{testcase} reported no figures"
    for line in lines:
        print(line)
        assert LINES[testcase].match(line), f"unparsed figure line: {line}"

    if testcase == "backoff_latency":
        matches = [LATENCY_LINE.match(line) for line in lines]
        found = {match.group(1): (int(match.group(2)), int(match.group(3))) for match in matches if match}
        assert set(found) == {"free", "busy"}, f"latency lines missing: {lines}"
        assert sum(count for _, count in found.values()) >= MIN_BACKOFFS, f"too few back-offs timed: {lines}"
        assert found["free"][1] > 0, "no back-off met a free channel"
        assert found["free"][0] <= BACKOFF_BOUND, f"back-off latency above the bound {BACKOFF_BOUND}: {lines}"

