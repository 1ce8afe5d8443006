# =============================================================================
# test_target3.py : pytest entry for the loop behaviour target
# =============================================================================

from __future__ import annotations

import json
import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
sys.path.insert(0, str(DV))

from common.runner import BUILD_ROOT, run_cocotb  # noqa: E402

BUILD = "loops_target3"
# The simulator's Python path is built from sys.path
for directory in (HERE, DV / "unit" / "lim", DV / "unit" / "bud"):
    if str(directory) not in sys.path:
        sys.path.insert(0, str(directory))


def run(testcase: str, points: str | None = None) -> dict:
    results = BUILD_ROOT / BUILD / f"{testcase}.json"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    env = {"TARGET3_RESULTS": str(results)}
    if points:
        env["TARGET3_POINTS"] = points
    try:
        run_cocotb(toplevel="pmc_lim_chain_tb", filelist="dv/unit/lim/chain.f",
                   test_module=HERE / "target3_tests.py", testcase=testcase, build_name=BUILD,
                   extra_env=env)
    finally:
        if results.is_file():
            for record in json.loads(results.read_text()).values():
                print(record["line"])
    return json.loads(results.read_text())


def test_target3_held_limits() -> None:
    """Every point under make target3, the two end points under make test."""
    points = os.environ.get("TARGET3_POINTS", "5,10,25,50,75,100" if os.environ.get("TARGET3_FULL") else "5,100")
    records = run("held_limits", points)
    assert len(records) == len(points.split(","))
    assert all(record["met"] for record in records.values())


def test_target3_tenfold_steps() -> None:
    records = run("tenfold_steps")
    assert len(records) == 2
    assert all(record["met"] for record in records.values())
