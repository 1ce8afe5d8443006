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


def pytest_sessionstart(session):
    # cocotb imports a test module by its bare name, so one name in two folders
    # can run the wrong module's tests
    names = {}
    for path in DV.rglob("*.py"):
        if path.name != "__init__.py" and "__pycache__" not in path.parts:
            if path.name in names:
                raise pytest.UsageError(f"module name {path.name} is used twice: {names[path.name]} and {path}")
            names[path.name] = path
