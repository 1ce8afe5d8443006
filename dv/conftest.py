# =============================================================================
# conftest.py : pytest set-up for every testbench
# =============================================================================

import sys
from pathlib import Path

import pytest

# Test modules import the helpers of dv/common as common.*
DV = Path(__file__).resolve().parent
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

# Run order of the test files, longest kinds first. Tests of one simulator
# wait for its single build, so one test of each build goes ahead of the rest
# and the builds overlap instead of queueing behind one another. Every
# top-level test file shares the one build of pmc_top.
ORDER = ["dv/tests/test_top", "dv/loops", "dv/tests/test_target", "dv/unit"]

# The longest tests, slowest first, start ahead of everything so that none of
# them is left running alone at the end. A test not listed keeps its place.
SLOWEST = [
    "dv/unit/pwe/test_pwe.py::test_pwe[accuracy]",
    "dv/tests/test_target2.py::test_target2[target2_unknown_point]",
    "dv/tests/test_top_capping.py::test_top_capping[capping_alert_every_phase]",
    "dv/loops/test_target3.py::test_target3_held_limits",
    "dv/tests/test_target2.py::test_target2[target2_voltage_sweep]",
    "dv/loops/test_target3.py::test_target3_tenfold_steps",
    "dv/unit/pwe/test_pwe.py::test_pwe[random_traffic]",
    "dv/unit/lim/test_lim.py::test_lim",
    "dv/unit/seq/test_seq.py::test_seq[late_ack_after_timeout]",
]


def _rank(item) -> int:
    path = item.path.relative_to(DV.parent).as_posix()
    return next((rank for rank, prefix in enumerate(ORDER) if path.startswith(prefix)), len(ORDER))


def _build_group(item) -> str:
    path = item.path.relative_to(DV.parent).as_posix()
    return ORDER[0] if path.startswith(ORDER[0]) else path


def pytest_collection_modifyitems(config, items):
    leaders, seen = [], set()
    for item in items:
        if _build_group(item) not in seen and _rank(item) < len(ORDER):
            seen.add(_build_group(item))
            leaders.append(item)
    slowest = sorted((item for item in items if item.nodeid in SLOWEST), key=lambda item: SLOWEST.index(item.nodeid))
    first = {id(item) for item in slowest}
    leaders = [item for item in sorted(leaders, key=_rank) if id(item) not in first]
    first |= {id(item) for item in leaders}
    rest = sorted((item for item in items if id(item) not in first), key=_rank)
    items[:] = slowest + leaders + rest


def pytest_sessionstart(session):
    # cocotb imports a test module by its bare name, so one name in two folders
    # can run the wrong module's tests
    names = {}
    for path in DV.rglob("*.py"):
        if path.name != "__init__.py" and "__pycache__" not in path.parts:
            if path.name in names:
                raise pytest.UsageError(f"module name {path.name} is used twice: {names[path.name]} and {path}")
            names[path.name] = path
