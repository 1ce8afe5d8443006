# =============================================================================
# loop_top_build.py : build and run the top-level loop bench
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
for folder in (HERE, DV, DV / "common", DV / "model", DV / "loops"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from common.runner import (BUILD_ARGS, BUILD_ERROR_MARKER, BUILD_ROOT, COVERAGE, COVERAGE_ARGS,  # noqa: E402
                           COVERAGE_ROOT, TIMESCALE, BuildError, check_results, read_filelist)

FILELIST = "dv/loops/top/loop_top.f"
TOPLEVEL = "pmc_loop_top_tb"
TEST_MODULE = "loop_top_tests"
# at most two simulators at a time on the shared machine
WORKERS = 2


class LoopVerilator(Verilator):
    """Verilator without --public-flat-rw and with --timing.

    The bench clock is an SV process and only the bench ports are public
    (marked in the source), which makes the top level about five times faster
    than a clock driven from Python with every signal public.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


def build(build_name: str) -> Path:
    sources, includes, defines = read_filelist(FILELIST)
    build_dir = BUILD_ROOT / build_name
    build_dir.mkdir(parents=True, exist_ok=True)
    build_args = BUILD_ARGS + ["--timing"] + (COVERAGE_ARGS if COVERAGE else [])
    runner = LoopVerilator()
    try:
        runner.build(sources=sources, includes=includes, defines=defines, build_args=build_args,
                     hdl_toplevel=TOPLEVEL, build_dir=build_dir, timescale=TIMESCALE,
                     log_file=build_dir / "build.log")
    except (RuntimeError, SystemExit) as error:
        log = build_dir / "build.log"
        tail = "\n".join(log.read_text(errors="replace").splitlines()[-40:]) if log.is_file() else ""
        raise BuildError(f"{BUILD_ERROR_MARKER}: {TOPLEVEL} did not build ({error})\n{tail}") from None
    return build_dir


def run(build_dir: Path, run_name: str, seed: int | None = None) -> dict:
    """Run one scenario in its own folder and return its figures."""
    if seed is None:
        seed = int(os.environ.get("PMC_SEED", "1"))
    test_dir = build_dir / run_name
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "figures.json"
    results.unlink(missing_ok=True)
    results_xml = test_dir / "results.xml"
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        (COVERAGE_ROOT / "lines").mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{COVERAGE_ROOT / 'lines' / build_dir.name}_{run_name}.dat")
    runner = LoopVerilator()
    runner.build_dir = build_dir
    runner.hdl_toplevel = TOPLEVEL
    runner.sim_hdl_toplevel = TOPLEVEL
    try:
        runner.test(test_module=TEST_MODULE, hdl_toplevel=TOPLEVEL, hdl_toplevel_lang="verilog", seed=seed,
                    plusargs=plusargs, build_dir=build_dir, test_dir=test_dir, results_xml=str(results_xml),
                    log_file=test_dir / "sim.log",
                    extra_env={"LOOP_TOP_RUN": run_name, "LOOP_TOP_RESULTS": str(results),
                               "PMC_SEED": str(seed)})
    except (RuntimeError, SystemExit):
        pass
    saved = json.loads(results.read_text()) if results.is_file() else {}
    record = next(iter(saved.values())) if len(saved) == 1 else {}
    failure = None
    try:
        check_results(results_xml)
    except AssertionError as error:
        failure = f"{error}, log in {test_dir / 'sim.log'}"
    return {"name": run_name, "figures": record, "failure": failure}


def run_all(build_dir: Path, run_names: list[str]) -> dict[str, dict]:
    with ThreadPoolExecutor(max_workers=WORKERS) as pool:
        futures = {name: pool.submit(run, build_dir, name) for name in run_names}
        return {name: future.result() for name, future in futures.items()}
