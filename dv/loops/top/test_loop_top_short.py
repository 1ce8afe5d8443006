# =============================================================================
# test_loop_top_short.py : one short target 3 point through pmc_top
# =============================================================================

from __future__ import annotations

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import loop_top_build  # noqa: E402

BUILD = "loop_top_short"


def test_loop_top_short() -> None:
    """Rise after enable and settling at 25 % of 500 W."""
    result = loop_top_build.run(loop_top_build.build(BUILD), "short_25")
    figures = result["figures"]
    print(figures.get("line", "no figures written"))
    assert figures, f"the run wrote no figures ({result['failure']})"
    assert result["failure"] is None, result["failure"] + ": " + figures["line"]
    assert figures["met"], figures["line"]
