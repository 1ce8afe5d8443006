# =============================================================================
# test_didt_short.py : short one cluster step and limit cycle check
# =============================================================================

from __future__ import annotations

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import didt_build  # noqa: E402
import didt_cases as dc  # noqa: E402

BUILD = "didt_short"

# The run simulates for a few seconds after a build of minutes, so the C++ is
# compiled without optimization
CXXFLAGS = "-O0"


def test_didt_short() -> None:
    """An idle-to-full step of one cluster must droop less with prediction on, and all eight held at
    full issue must not cross emergency again once the release at reset has settled."""
    cases = dc.pair("one", "one cluster", dc.ONE)
    limit = dc.limit_cycle(window=dc.LIMIT_SHORT_WINDOW, settle=dc.LIMIT_SHORT_SETTLE)
    outcomes = didt_build.run(didt_build.build(BUILD, CXXFLAGS), "short", cases + limit)
    for case in cases + limit:
        outcome = outcomes[case.name]
        print(outcome["figures"]["line"] if "figures" in outcome else f"didt: {case.label}: no figures")
    for case in limit:
        if "figures" in outcomes[case.name]:
            print(outcomes[case.name]["figures"]["crossing_line"])
    for case in cases + limit:
        assert not outcomes[case.name]["checks"], f"{case.label}: " + "; ".join(outcomes[case.name]["checks"])
    off, on = (outcomes[case.name]["figures"] for case in cases)
    assert off["emergency_cycles"] > 0, "the step with prediction off does not reach the emergency threshold"
    reason = dc.compare(off, on)
    assert reason is None, reason
    old, new = (outcomes[case.name]["figures"] for case in limit)
    reason = dc.limit_verdict(old, new)
    assert reason is None, reason
