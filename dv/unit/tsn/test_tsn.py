# =============================================================================
# test_tsn.py : pytest entry for the thermal sensing unit bench
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from runner import run_cocotb  # noqa: E402

HERE = Path(__file__).resolve().parent

TESTS = [
    "random_traffic",
    "back_to_back_sensor",
    "calibration_access",
    "short_period",
    "hot_hysteresis",
    "critical_trip_holds",
    "threshold_lowered",
    "reset_mid_traffic",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_tsn(testcase):
    run_cocotb(
        toplevel="pmc_tsn",
        filelist="rtl/tsn/pmc_tsn.f",
        test_module=HERE / "tsn_tests.py",
        testcase=testcase,
        build_name="unit_tsn",
    )


# the size of a reduced layout, two domains of sixteen sensors
REDUCED = {"NumSensors": 32, "NumDomains": 2}


@pytest.mark.parametrize("testcase", TESTS)
def test_tsn_reduced(testcase):
    run_cocotb(
        toplevel="pmc_tsn",
        filelist="rtl/tsn/pmc_tsn.f",
        test_module=HERE / "tsn_tests.py",
        testcase=testcase,
        parameters=REDUCED,
        build_name="unit_tsn_reduced",
        extra_env={"PMC_TSN_SENSORS": str(REDUCED["NumSensors"]), "PMC_TSN_DOMAINS": str(REDUCED["NumDomains"])},
    )
