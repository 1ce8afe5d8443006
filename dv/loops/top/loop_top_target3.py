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
# LOOP_TOP_TRIM picks the modes: off, on, ldo (trimming with LDO control), both (off and on) or all
MODES = {"off": [""], "on": ["trim_"], "ldo": ["ldo_"], "both": ["", "trim_"],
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
    assert result["failure"] is None, result["failure"] + ": " + figures["line"]
    assert figures["met"], figures["line"]
