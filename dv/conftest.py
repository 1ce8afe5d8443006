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

# Test modules that build into the same folder run on one worker, one after
# another, so parallel runs never rebuild a simulator that another one uses.
SHARED_BUILDS = {
    "test_target2.py": "test_top_estimator.py",
    "test_top_thermal.py": "test_top_droop.py",
}


def pytest_collection_modifyitems(config, items):
    for item in items:
        name = item.path.name
        item.add_marker(pytest.mark.xdist_group(SHARED_BUILDS.get(name, name)))


def pytest_sessionstart(session):
    # cocotb imports a test module by its bare name, so one name in two folders
    # can run the wrong module's tests
    names = {}
    for path in DV.rglob("*.py"):
        if path.name != "__init__.py" and "__pycache__" not in path.parts:
            if path.name in names:
                raise pytest.UsageError(f"module name {path.name} is used twice: {names[path.name]} and {path}")
            names[path.name] = path
