# =============================================================================
# didt_build.py : build and run the di/dt plant bench
# =============================================================================

from __future__ import annotations

import json
import os
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from cocotb_tools.runner import Verilator

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
for folder in (HERE, DV, DV / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import didt_cases as dc  # noqa: E402
from common.runner import (BUILD_ARGS, BUILD_ERROR_MARKER, BUILD_ROOT, COVERAGE, COVERAGE_ARGS,  # noqa: E402
                           COVERAGE_ROOT, TIMESCALE, BuildError, check_results, read_filelist)

FILELIST = "dv/loops/didt/didt.f"
TOPLEVEL = "pmc_didt_tb"
TEST_MODULE = "didt_tests"
# at most two simulators at a time on the shared machine
WORKERS = 2


class PlantVerilator(Verilator):
    """Verilator with --timing, only the bench ports public and two compile jobs."""

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        make = commands[1]
        if "-j" in make:
            make[make.index("-j") + 1] = str(WORKERS)
        return commands


def build(build_name: str, cxxflags: str = "") -> Path:
    sources, includes, defines = read_filelist(FILELIST)
    build_dir = BUILD_ROOT / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    build_args = BUILD_ARGS + ["--timing"] + (COVERAGE_ARGS if COVERAGE else [])
    build_args += ["-CFLAGS", cxxflags] if cxxflags else []
    runner = PlantVerilator()
    try:
        runner.build(sources=sources, includes=includes, defines=defines, build_args=build_args,
                     parameters={"HintLead": dc.HINT_LEAD}, hdl_toplevel=TOPLEVEL, build_dir=build_dir,
                     timescale=TIMESCALE, log_file=build_dir / "build.log")
    except (RuntimeError, SystemExit) as error:
        log = build_dir / "build.log"
        tail = "\n".join(log.read_text(errors="replace").splitlines()[-40:]) if log.is_file() else ""
        raise BuildError(f"{BUILD_ERROR_MARKER}: {TOPLEVEL} did not build ({error})\n{tail}") from None
    return build_dir


def run(build_dir: Path, run_name: str, cases: list[dc.Case], trace: bool = False) -> dict:
    """Run a list of cases in one simulation and return their outcomes by name."""
    seed = int(os.environ.get("PMC_SEED", "1"))
    test_dir = build_dir / run_name
    test_dir.mkdir(parents=True, exist_ok=True)
    case_file = test_dir / "cases.json"
    case_file.write_text(json.dumps([case.as_dict() for case in cases], indent=1))
    results = test_dir / "results.json"
    results.unlink(missing_ok=True)
    results_xml = test_dir / "results.xml"
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if trace:
        plusargs.append(f"+didt_trace={test_dir / 'trace.txt'}")
    if COVERAGE:
        (COVERAGE_ROOT / "lines").mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{COVERAGE_ROOT / 'lines' / build_dir.name}_{run_name}.dat")
    runner = PlantVerilator()
    runner.build_dir = build_dir
    runner.hdl_toplevel = TOPLEVEL
    runner.sim_hdl_toplevel = TOPLEVEL
    try:
        runner.test(test_module=TEST_MODULE, hdl_toplevel=TOPLEVEL, hdl_toplevel_lang="verilog", seed=seed,
                    plusargs=plusargs, build_dir=build_dir, test_dir=test_dir, results_xml=str(results_xml),
                    log_file=test_dir / "sim.log",
                    extra_env={"DIDT_CASES": str(case_file), "DIDT_RESULTS": str(results), "PMC_SEED": str(seed)})
    except (RuntimeError, SystemExit):
        pass
    outcomes = json.loads(results.read_text()) if results.is_file() else {}
    complete = outcomes.pop("complete", False)
    try:
        check_results(results_xml)
    except AssertionError as error:
        # a failure that no case check explains, such as a run that ended
        # early, fails every case
        failure = f"{error}, log in {test_dir / 'sim.log'}"
        if not complete or not any(outcome["checks"] for outcome in outcomes.values()):
            for case in cases:
                outcomes.setdefault(case.name, {"raw": None, "checks": []})["checks"].append(failure)
    return outcomes


def run_split(build_dir: Path, run_name: str, cases: list[dc.Case]) -> dict:
    """Cases shared out over two simulations, outcomes in case order."""
    halves = [cases[index::WORKERS] for index in range(WORKERS)]
    with ThreadPoolExecutor(max_workers=WORKERS) as pool:
        futures = [pool.submit(run, build_dir, f"{run_name}_{index}", half)
                   for index, half in enumerate(halves) if half]
        merged: dict = {}
        for future in futures:
            merged.update(future.result())
    return {case.name: merged[case.name] for case in cases}
