# =============================================================================
# didt_full.py : every di/dt step, with the hint size and resonance sweeps
# =============================================================================

from __future__ import annotations

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import didt_build  # noqa: E402
import didt_cases as dc  # noqa: E402

BUILD = "didt"
SCENARIOS = dc.scenarios()
SWEEPS = dc.sweeps()
LIMIT = dc.limit_cycle()
PAIRS = [(SCENARIOS + SWEEPS)[index:index + 2] for index in range(0, len(SCENARIOS) + len(SWEEPS), 2)]


@pytest.fixture(scope="module")
def outcomes() -> dict[str, dict]:
    results = didt_build.run_split(didt_build.build(BUILD), "full", SCENARIOS + SWEEPS + LIMIT)
    for name, outcome in results.items():
        print(outcome["figures"]["line"] if "figures" in outcome else f"didt: {name}: no figures")
    for case in [case for case in SCENARIOS + LIMIT if not case.prediction and case.clusters == dc.ALL]:
        figures = results[case.name].get("figures")
        print(figures["crossing_line"] if figures else f"didt: {case.name}: no figures")
    return results


def judge(outcomes: dict[str, dict], off_case: dc.Case, on_case: dc.Case) -> tuple[dict, dict]:
    for case in (off_case, on_case):
        outcome = outcomes[case.name]
        assert not outcome["checks"], f"{case.label}: " + "; ".join(outcome["checks"])
    return outcomes[off_case.name]["figures"], outcomes[on_case.name]["figures"]


@pytest.mark.parametrize("off_case, on_case", PAIRS[:len(SCENARIOS) // 2], ids=lambda case: case.name)
def test_didt_scenario(outcomes, off_case, on_case) -> None:
    off, on = judge(outcomes, off_case, on_case)
    assert off["emergency_cycles"] > 0, f"{off_case.label}: the step does not reach the emergency threshold"
    reason = dc.compare(off, on)
    assert reason is None, f"{on_case.label}: {reason}"


@pytest.mark.parametrize("off_case, on_case", PAIRS[len(SCENARIOS) // 2:], ids=lambda case: case.name)
def test_didt_sweep(outcomes, off_case, on_case) -> None:
    """A sweep point passes its checks, and prediction never deepens the droop."""
    off, on = judge(outcomes, off_case, on_case)
    assert on["droop_mv"] <= off["droop_mv"], (
        f"{on_case.label}: prediction deepened the droop ({off['droop_mv']:.1f} mV off, {on['droop_mv']:.1f} mV on)")


def test_didt_limit_cycle(outcomes) -> None:
    """All eight clusters held at full issue with prediction off: the old release keeps crossing
    emergency, and the release at reset settles under the bound."""
    old, new = judge(outcomes, *LIMIT)
    assert old["emergency_cycles"] > 0 and new["emergency_cycles"] > 0, "the step does not reach emergency"
    reason = dc.limit_verdict(old, new)
    assert reason is None, reason
