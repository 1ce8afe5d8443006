# =============================================================================
# loop_top_target3.py : every target 3 run through pmc_top
# =============================================================================

from __future__ import annotations

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import loop_top_build  # noqa: E402
import loop_top_plant  # noqa: E402

BUILD = "loop_top"
# LOOP_TOP_TRIM picks the modes: off, on, ldo (trimming with LDO control, with the trimmed runs that
# it is compared with), both (off and on) or all
MODES = {"off": [""], "on": ["trim_"], "ldo": ["trim_", "ldo_"], "both": ["", "trim_"],
         "all": ["", "trim_", "ldo_"]}[os.environ.get("LOOP_TOP_TRIM", "all")]
# the longest runs first, so they overlap the others
RUNS = ([f"{mode}tenfold" for mode in MODES]
        + [f"{mode}held_{p}" for p in loop_top_plant.POINTS_PERCENT for mode in MODES])


@pytest.fixture(scope="module")
def results() -> dict[str, dict]:
    outcome = loop_top_build.run_all(loop_top_build.build(BUILD), RUNS)
    for name in RUNS:
        print(outcome[name]["figures"].get("line", f"loop_top {name}: no figures ({outcome[name]['failure']})"))
    return outcome


@pytest.mark.parametrize("name", RUNS)
def test_loop_top_target3(results, name) -> None:
    result = results[name]
    figures = result["figures"]
    assert figures, f"{name} wrote no figures ({result['failure']})"
    problems = [] if result["failure"] is None else [result["failure"]]
    if not figures["met"]:
        problems.append("target 3 missed")
    if name.startswith("ldo_"):
        problems += droop_vs_trimmed(results, name)
    assert not problems, "; ".join(problems) + ": " + figures["line"]


def droop_vs_trimmed(results: dict[str, dict], name: str) -> list[str]:
    """LDO control must not lengthen the droop response of the same run with it off."""
    trimmed_name = "trim_" + name.removeprefix("ldo_")
    trimmed = results.get(trimmed_name, {}).get("figures", {}).get("trim", {})
    droop = results[name]["figures"].get("trim", {}).get("droop_cycles")
    if "droop_cycles" not in trimmed or droop is None:
        return [f"no droop cycles to compare {name} with {trimmed_name}"]
    if droop > trimmed["droop_cycles"]:
        return [f"droop response {droop} cycles, {trimmed['droop_cycles']} with LDO control off ({trimmed_name})"]
    return []
