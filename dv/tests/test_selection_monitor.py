# =============================================================================
# test_selection_monitor.py : held raise cover point on register traffic
# =============================================================================

from __future__ import annotations

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
for folder in (DV, DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import common.regmap as regmap  # noqa: E402
from env import coverage  # noqa: E402
from env.apb import Completion  # noqa: E402

WATT = 128
# entries 28 to 31 of the selection example, every lower entry below 40 W
NOMINALS = [e * WATT for e in range(28)] + [40 * WATT, 44 * WATT, 48 * WATT, 52 * WATT]


class Traffic:
    """Completions in cycle order, two cycles per access, fed to one monitor."""

    def __init__(self, monitor: coverage.SelectionMonitor) -> None:
        self.monitor = monitor
        self.cycle = 0

    def access(self, write: bool, address: int, data: int) -> None:
        self.cycle += 2
        completion = Completion(cycle=self.cycle, write=write, address=address, wdata=data if write else 0,
                                strobe=0xF, error=False, rdata=0 if write else data, waits=0)
        self.monitor.completion(completion, self.cycle - 1)

    def write(self, address: int, data: int) -> None:
        self.access(True, address, data)

    def read(self, address: int, data: int) -> None:
        self.access(False, address, data)

    def commit(self, domain: int, nominals: list[int]) -> None:
        for entry, nominal in enumerate(nominals):
            self.write(regmap.PMC_PSTATE_W0(domain, entry), nominal << 16 | 8 << 8 | 40)
        self.write(regmap.PMC_GLB_PST_COMMIT, 1 << domain)
        self.read(regmap.PMC_GLB_PST_COMMIT, 0)
        self.read(regmap.PMC_GLB_PST_DONE, 1 << domain)

    def pass_seen(self, domain: int, grant_w: float, goal: int, lead: int = 10) -> None:
        """A grant read, then a goal read set up lead cycles later."""
        self.read(regmap.PMC_BUD_GRANT(domain), round(grant_w * WATT))
        self.cycle += lead - 2
        self.read(regmap.PMC_SEQ_STATE(domain), goal << regmap.PMC_SEQ_STATE_TARGET_LSB)


@pytest.fixture
def hits(monkeypatch) -> list[tuple[str, str]]:
    seen: list[tuple[str, str]] = []
    monkeypatch.setattr(coverage, "hit", lambda point, value: seen.append((point, value)))
    return seen


def enabled(domain: int = 0, shift: int = 4) -> Traffic:
    traffic = Traffic(coverage.SelectionMonitor())
    traffic.commit(domain, NOMINALS)
    traffic.write(regmap.PMC_SEQ_REQUEST(domain), 31)
    traffic.write(regmap.PMC_SEQ_HYSTERESIS, shift)
    traffic.write(regmap.PMC_GLB_CTRL, regmap.PMC_CTRL_ENABLE)
    return traffic


def test_selection_example(hits):
    """The rows of the selection example, then a raise to the request on a grant equal to its nominal power."""
    traffic = enabled()
    traffic.pass_seen(0, 47.0, 29)
    assert hits == []
    for grant_w, goal, expected in ((49.0, 29, ["held"]), (51.5, 30, ["released"]), (47.0, 29, []),
                                    (43.0, 28, []), (46.0, 28, ["held"]), (52.0, 31, ["released", "request"])):
        hits.clear()
        traffic.pass_seen(0, grant_w, goal)
        assert hits == [("top.sequencer.raise", name) for name in expected], (grant_w, goal)


def test_request_from_reset(hits):
    traffic = enabled()
    traffic.pass_seen(0, 52.0, 31)
    assert hits == [("top.sequencer.raise", "request")]


def test_no_margin_no_hold(hits):
    traffic = enabled(shift=0)
    traffic.pass_seen(0, 47.0, 29)
    traffic.pass_seen(0, 49.0, 30)
    traffic.pass_seen(0, 52.0, 31)
    assert hits == []


@pytest.mark.parametrize("case", ["goal_off_rule", "grant_too_close", "no_grant_read", "disabled",
                                  "commit_pending", "commit_refused"])
def test_not_judged(hits, case):
    """Goals that the reads cannot tie to a selection with the hysteresis are never a hit."""
    traffic = enabled()
    traffic.pass_seen(0, 47.0, 29)
    if case == "goal_off_rule":
        traffic.pass_seen(0, 49.0, 28)
    elif case == "grant_too_close":
        traffic.pass_seen(0, 49.0, 29, lead=coverage.SelectionMonitor.GRANT_LEAD - 1)
    elif case == "no_grant_read":
        # the grant read belongs to the first goal read, too close to be judged
        traffic.read(regmap.PMC_BUD_GRANT(0), 49 * WATT)
        traffic.read(regmap.PMC_SEQ_STATE(0), 29 << regmap.PMC_SEQ_STATE_TARGET_LSB)
        traffic.cycle += 10
        traffic.read(regmap.PMC_SEQ_STATE(0), 29 << regmap.PMC_SEQ_STATE_TARGET_LSB)
    elif case == "disabled":
        traffic.write(regmap.PMC_GLB_CTRL, 0)
        traffic.pass_seen(0, 49.0, 29)
    elif case == "commit_pending":
        traffic.write(regmap.PMC_GLB_PST_COMMIT, 1)
        traffic.pass_seen(0, 49.0, 29)
    else:
        traffic.write(regmap.PMC_GLB_PST_COMMIT, 1)
        traffic.read(regmap.PMC_GLB_PST_COMMIT, 0)
        traffic.read(regmap.PMC_GLB_PST_REFUSED, 1)
        traffic.pass_seen(0, 49.0, 29)
        assert hits == [("top.sequencer.raise", "held")]
        return
    assert hits == []
