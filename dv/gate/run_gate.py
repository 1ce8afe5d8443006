#!/usr/bin/env python3
# =============================================================================
# run_gate.py : run the netlist tests in Icarus
# =============================================================================

from __future__ import annotations

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
ROOT = DV.parent
for directory in (HERE, DV, DV / "tests", DV / "common"):
    sys.path.insert(0, str(directory))

from cocotb_tools.runner import get_runner  # noqa: E402

from runner import check_results  # noqa: E402

NETLIST = ROOT / "build/syn/results/asap7/pmc_top/base/1_2_yosys.v"
CELLS = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7/verilog/stdcell"


def main() -> int:
    if not NETLIST.is_file():
        print(f"gatesim: FAIL no netlist {NETLIST}, run make synth first")
        return 1
    models = sorted(CELLS.glob("asap7sc7p5t_*_RVT_*.v")) + [CELLS / "empty.v"]
    if len(models) < 6:
        print(f"gatesim: FAIL ASAP7 cell models missing in {CELLS}")
        return 1

    build = ROOT / "build/gatesim"
    runner = get_runner("icarus")
    runner.build(
        sources=[NETLIST, HERE / "fakeram_models.v", *models],
        hdl_toplevel="pmc_top",
        build_dir=build,
        timescale=("1ns", "1ps"),
        build_args=["-g2012"],
        log_file=build / "build.log",
    )
    pythonpath = os.pathsep.join(str(d) for d in (HERE, DV, DV / "tests", DV / "common"))
    results = build / "results.xml"
    results.unlink(missing_ok=True)
    tests = sys.argv[1:] or None
    try:
        runner.test(
            test_module="gate_tests",
            hdl_toplevel="pmc_top",
            testcase=tests,
            build_dir=build,
            results_xml=str(results),
            extra_env={"PYTHONPATH": pythonpath + os.pathsep + os.environ.get("PYTHONPATH", "")},
        )
    except (RuntimeError, SystemExit):
        pass
    ran = check_results(results)
    print(f"gatesim: {ran} tests passed on {NETLIST.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
