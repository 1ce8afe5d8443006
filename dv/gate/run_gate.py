#!/usr/bin/env python3
# =============================================================================
# run_gate.py : run the netlist tests in Icarus and Verilator
# =============================================================================

from __future__ import annotations

import argparse
import filecmp
import os
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parent
ROOT = DV.parent
for directory in (HERE, DV, DV / "tests", DV / "common"):
    sys.path.insert(0, str(directory))

import cocotb_tools.runner as cocotb_runner  # noqa: E402
from cocotb_tools.runner import Verilator, get_runner  # noqa: E402

import runner  # noqa: E402
from expand_netlist import check_cells, expand  # noqa: E402

NETLIST = Path(os.environ.get("PMC_NETLIST", ROOT / "build/syn/results/asap7/pmc_top/base/1_2_yosys.v"))
PLATFORM = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms/asap7"
CELLS = PLATFORM / "verilog/stdcell"
BUILD = ROOT / "build"

# Liberty files of the flow's RVT cells at its setup corner
LIBERTY = [PLATFORM / "lib/NLDM" / name for name in (
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
)]

# The reset test needs four-state values, so it runs in Icarus. The rest
# run in Verilator, where the netlist runs about fifty times faster.
ICARUS_TESTS = ["gate_reset_from_x"]
VERILATOR_TESTS = [
    "gate_telemetry_estimate", "gate_budget_and_pstate", "code_at_threshold", "gate_trim_steps_and_backoff",
    "gate_ldo_regulate",
]

# Half a million statements compile into large C++ files, and memory is
# the limit on a shared machine, so at most three compile jobs run. Without
# optimization the compile takes a quarter of the time and the tests run at
# half the speed, the better trade for a few thousand cycles per test.
COMPILE_JOBS = 3
OPTIMIZE = "-O0"


class NetlistVerilator(Verilator):
    """Verilator runner with only the top-level ports visible to cocotb.

    Every net public would keep each of the netlist's nets alive in the
    model, so the control file makes the ports public instead.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        commands[1] += [f"OPT_FAST={OPTIMIZE}", f"OPT_SLOW={OPTIMIZE}", f"OPT_GLOBAL={OPTIMIZE}"]
        return commands


def python_path() -> dict[str, str]:
    folders = os.pathsep.join(str(d) for d in (HERE, DV, DV / "tests", DV / "common"))
    return {"PYTHONPATH": folders + os.pathsep + os.environ.get("PYTHONPATH", "")}


def report(part: str, results: Path, start: float) -> bool:
    try:
        ran = runner.check_results(results)
    except runner.TestFailure as error:
        print(f"gatesim: FAIL {part}: {error}")
        return False
    print(f"gatesim: {part}: {ran} tests passed on {NETLIST} in {time.time() - start:.0f} s")
    return True


# ---- Icarus ---------------------------------------------------------------------


def run_icarus(tests: list[str]) -> bool:
    models = sorted(CELLS.glob("asap7sc7p5t_*_RVT_*.v")) + [CELLS / "empty.v"]
    if len(models) < 6:
        print(f"gatesim: FAIL ASAP7 cell models missing in {CELLS}")
        return False

    start = time.time()
    build = BUILD / "gatesim"
    simulator = get_runner("icarus")
    simulator.build(
        sources=[NETLIST, HERE / "fakeram_models.v", *models],
        hdl_toplevel="pmc_top",
        build_dir=build,
        timescale=runner.TIMESCALE,
        build_args=["-g2012"],
        log_file=build / "build.log",
    )
    results = build / "results.xml"
    results.unlink(missing_ok=True)
    try:
        simulator.test(
            test_module="gate_tests",
            hdl_toplevel="pmc_top",
            testcase=tests,
            build_dir=build,
            results_xml=str(results),
            extra_env=python_path(),
        )
    except (RuntimeError, SystemExit):
        pass
    return report("icarus", results, start)


# ---- Verilator ------------------------------------------------------------------


def run_verilator(tests: list[str]) -> bool:
    missing = [str(path) for path in LIBERTY if not path.is_file()]
    if missing:
        print(f"gatesim: FAIL Liberty files missing: {' '.join(missing)}")
        return False

    start = time.time()
    build = BUILD / "gatesim_verilator"
    build.mkdir(parents=True, exist_ok=True)
    # Verilator skips its step when its inputs are unchanged, so an
    # identical expansion must keep the old file and its time stamp
    expanded = build / "netlist.v"
    fresh = build / "netlist.v.new"
    used = expand(NETLIST, LIBERTY, fresh, build / "cells")
    if expanded.is_file() and filecmp.cmp(fresh, expanded, shallow=False):
        fresh.unlink()
    else:
        fresh.replace(expanded)
    print(f"gatesim: expanded {sum(used.values())} cells of {len(used)} types in {time.time() - start:.0f} s")
    problem = check_cells(LIBERTY, sorted(used), build / "cells")
    if problem:
        print(f"gatesim: FAIL expanded cells against their Liberty models: {problem}")
        return False
    print("gatesim: every expanded cell type equals its Liberty model over 16 cycles")

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = COMPILE_JOBS
    simulator = NetlistVerilator()
    try:
        simulator.build(
            sources=[HERE / "netlist.vlt", expanded, HERE / "fakeram_models.v"],
            hdl_toplevel="pmc_top",
            build_dir=build,
            timescale=runner.TIMESCALE,
            build_args=runner.BUILD_ARGS + ["-Wno-lint", "-Wno-style"],
            log_file=build / "build.log",
        )
    except (RuntimeError, SystemExit) as error:
        print(f"gatesim: FAIL verilator build ({error}), see {build / 'build.log'}")
        return False
    print(f"gatesim: verilator build done in {time.time() - start:.0f} s")

    start = time.time()
    results = build / "results.xml"
    results.unlink(missing_ok=True)
    seed = int(os.environ.get("PMC_SEED", runner.DEFAULT_SEED))
    try:
        simulator.test(
            test_module="gate_tests",
            hdl_toplevel="pmc_top",
            testcase=tests,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            build_dir=build,
            results_xml=str(results),
            extra_env=python_path(),
        )
    except (RuntimeError, SystemExit):
        pass
    return report("verilator", results, start)


def main() -> int:
    parser = argparse.ArgumentParser(description="netlist tests of pmc_top")
    parser.add_argument("--simulator", choices=("icarus", "verilator", "both"), default="both")
    parser.add_argument("tests", nargs="*", help="cocotb tests to run (default: all of the simulator's)")
    arguments = parser.parse_args()

    if not NETLIST.is_file():
        print(f"gatesim: FAIL no netlist {NETLIST}, run make synth first")
        return 1

    passed = True
    if arguments.simulator in ("icarus", "both"):
        tests = [t for t in arguments.tests if t in ICARUS_TESTS] if arguments.tests else ICARUS_TESTS
        passed &= run_icarus(tests) if tests else True
    if arguments.simulator in ("verilator", "both"):
        tests = [t for t in arguments.tests if t not in ICARUS_TESTS] if arguments.tests else VERILATOR_TESTS
        passed &= run_verilator(tests) if tests else True
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
