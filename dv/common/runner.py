# =============================================================================
# runner.py : build and run cocotb testbenches on Verilator
# =============================================================================

from __future__ import annotations

import fcntl
import hashlib
import json
import os
import sys
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import get_runner

REPO_ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = REPO_ROOT / "build"
DEFAULT_SEED = 1
TIMESCALE = ("1ns", "1ps")

# Lint runs separately with -Wall, so warnings do not stop a simulation build
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
]

# C++ flags added after Verilator's own, so PMC_CXXFLAGS=-O0 overrides its -Os.
# The mutant runs set -O0, because each of them builds a simulator for one test.
CXXFLAGS = os.environ.get("PMC_CXXFLAGS", "").strip()
CXXFLAGS_ARGS = ["-CFLAGS", CXXFLAGS] if CXXFLAGS else []

# Line and branch points of the RTL, turned on by PMC_COVERAGE=1. Every run
# writes its own data file, and the report step merges them.
COVERAGE = os.environ.get("PMC_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line"]
COVERAGE_ROOT = BUILD_ROOT / "coverage"

# Marker searched for by the mutant runner to tell a build error from a kill
BUILD_ERROR_MARKER = "pmc-build-error"


def _python_first_on_path() -> None:
    """Put a python3 that is this interpreter first on PATH.

    cocotb passes sys.path to the simulator build as PYTHONPATH, and
    Verilator's makefile runs the python3 found on PATH. Where that is another
    version of Python (as /usr/bin/python3 is on some machines), it would load
    this interpreter's standard library and stop. A link in the build folder
    makes both the same.
    """
    folder = BUILD_ROOT / "python"
    folder.mkdir(parents=True, exist_ok=True)
    link = folder / "python3"
    if not (link.is_symlink() and os.readlink(link) == sys.executable):
        new_link = folder / f"python3.{os.getpid()}"
        new_link.unlink(missing_ok=True)
        new_link.symlink_to(sys.executable)
        os.replace(new_link, link)
    if os.environ.get("PATH", "").split(os.pathsep)[0] != str(folder):
        os.environ["PATH"] = f"{folder}{os.pathsep}{os.environ.get('PATH', '')}"


_python_first_on_path()


class BuildError(RuntimeError):
    pass


class TestFailure(AssertionError):
    __test__ = False


# ---- File lists ---------------------------------------------------------------


def read_filelist(filelist: str | os.PathLike) -> tuple[list[Path], list[Path], dict[str, str]]:
    """Return the sources, include directories and defines of a .f file.

    Paths are relative to the repository root. Nested -f files are followed.
    Anything else raises, so a file list never loses a line silently.
    """
    path = _repo_path(filelist)
    sources: list[Path] = []
    includes: list[Path] = []
    defines: dict[str, str] = {}

    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.split("//", 1)[0].split("#", 1)[0].strip()
        tokens = line.split()
        index = 0
        while index < len(tokens):
            token = tokens[index]
            if token.startswith("+incdir+"):
                includes += [_repo_path(d) for d in token[len("+incdir+"):].split("+") if d]
            elif token.startswith("+define+"):
                for item in token[len("+define+"):].split("+"):
                    name, _, value = item.partition("=")
                    defines[name] = value or "1"
            elif token == "-f" and index + 1 < len(tokens):
                index += 1
                nested = read_filelist(tokens[index])
                sources += nested[0]
                includes += nested[1]
                defines.update(nested[2])
            elif token.startswith(("-", "+")):
                raise ValueError(f"{path}:{number}: unsupported option {token!r}")
            else:
                source = _repo_path(token)
                if not source.is_file():
                    raise FileNotFoundError(f"{path}:{number}: {source} not found")
                sources.append(source)
            index += 1

    return sources, includes, defines


def _repo_path(name: str | os.PathLike) -> Path:
    path = Path(name)
    return path if path.is_absolute() else REPO_ROOT / path


# ---- Results --------------------------------------------------------------------


def check_results(results_xml: Path) -> int:
    """Raise unless the results file holds at least one test and no failure."""
    if not results_xml.is_file():
        raise TestFailure(f"no results file {results_xml}: the simulation ended abnormally")

    ran = failed = 0
    failed_names = []
    for case in ElementTree.parse(results_xml).getroot().iter("testcase"):
        if case.find("skipped") is not None:
            continue
        ran += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            failed_names.append(case.get("name", "?"))

    if ran == 0:
        raise TestFailure(f"no cocotb test ran ({results_xml})")
    if failed:
        raise TestFailure(f"{failed} of {ran} cocotb tests failed: {', '.join(failed_names)}")
    return ran


# ---- Build and run ---------------------------------------------------------------


def run_cocotb(
    toplevel: str,
    filelist: str | os.PathLike | None,
    test_module: str | os.PathLike,
    testcase: str | list[str] | None = None,
    parameters: dict[str, object] | None = None,
    defines: dict[str, object] | list[str] | None = None,
    build_name: str | None = None,
    extra_env: dict[str, str] | None = None,
    seed: int | None = None,
    extra_sources: list[str | os.PathLike] | None = None,
) -> int:
    """Build toplevel from filelist and run the cocotb tests of test_module.

    test_module is a module name on sys.path or the path of its .py file.
    Returns the number of tests that ran, and raises on any failure.
    """
    if seed is None:
        seed = int(os.environ.get("PMC_SEED", DEFAULT_SEED))

    sources: list[Path] = []
    includes: list[Path] = []
    all_defines: dict[str, object] = {}
    if filelist is not None:
        sources, includes, list_defines = read_filelist(filelist)
        all_defines.update(list_defines)
    sources += [_repo_path(s) for s in extra_sources or []]
    if not sources:
        raise ValueError("no HDL sources given")
    if isinstance(defines, (list, tuple)):
        all_defines.update({name: 1 for name in defines})
    elif defines:
        all_defines.update({name: 1 if value is None else value for name, value in defines.items()})

    # The simulator imports the test module through PYTHONPATH, built from sys.path
    module_name = str(test_module)
    if module_name.endswith(".py"):
        module_path = _repo_path(module_name).resolve()
        module_name = module_path.stem
        _prepend_path(module_path.parent)
    _prepend_path(REPO_ROOT / "dv")

    # Simulators are shared by content, and build_name names the run folder
    build_args = BUILD_ARGS + (COVERAGE_ARGS if COVERAGE else []) + CXXFLAGS_ARGS
    build_dir = _build_simulator(toplevel, sources, includes, all_defines, parameters or {}, build_args)
    run_dir = BUILD_ROOT / (build_name or toplevel)
    run_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")

    label = "all" if testcase is None else "_".join([testcase] if isinstance(testcase, str) else testcase)
    run_label = f"{build_name or toplevel}_{module_name}_{label}"
    results_xml = run_dir / f"results_{module_name}_{label}.xml"
    results_xml.unlink(missing_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    environment = dict(extra_env or {})
    if COVERAGE:
        (COVERAGE_ROOT / "lines").mkdir(parents=True, exist_ok=True)
        (COVERAGE_ROOT / "points").mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{COVERAGE_ROOT / 'lines' / run_label}.dat")
        environment.setdefault("PMC_COVER_FILE", str(COVERAGE_ROOT / "points" / f"{run_label}.yml"))
    try:
        runner.test(
            test_module=module_name,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=plusargs,
            extra_env=environment,
            build_dir=build_dir,
            test_dir=run_dir,
            results_xml=str(results_xml),
        )
    except (RuntimeError, SystemExit) as error:
        # A failed test or an assertion stop ends here; the results file tells which
        check_results(results_xml)
        raise TestFailure(f"simulator failed after all tests passed ({error})") from None

    return check_results(results_xml)


def _build_simulator(
    toplevel: str,
    sources: list[Path],
    includes: list[Path],
    defines: dict[str, object],
    parameters: dict[str, object],
    build_args: list[str],
) -> Path:
    """Build once per distinct simulator and return its folder.

    The folder is named by a hash of the build options, and a stamp holding a
    hash of the source text tells whether it is current. Parallel callers wait
    on a lock, so one of them builds and the others reuse its simulator.
    """
    options = json.dumps([toplevel, [str(s) for s in sources], [str(i) for i in includes],
                          sorted((k, str(v)) for k, v in defines.items()),
                          sorted((k, str(v)) for k, v in parameters.items()), build_args])
    name = f"{toplevel}_{hashlib.sha256(options.encode()).hexdigest()[:12]}"
    build_dir = BUILD_ROOT / "sim" / name
    build_dir.mkdir(parents=True, exist_ok=True)

    text = hashlib.sha256(options.encode())
    headers = sorted(path for directory in includes for path in directory.glob("*") if path.is_file())
    for path in list(sources) + headers:
        text.update(str(path).encode() + b"\0" + path.read_bytes())
    stamp = build_dir / "stamp"

    with open(BUILD_ROOT / "sim" / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.is_file() and stamp.read_text() == text.hexdigest():
            return build_dir
        stamp.unlink(missing_ok=True)
        try:
            get_runner("verilator").build(
                sources=sources,
                includes=includes,
                defines=defines,
                parameters=parameters,
                build_args=build_args,
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                timescale=TIMESCALE,
                log_file=build_dir / "build.log",
            )
        except (RuntimeError, SystemExit) as error:
            log = build_dir / "build.log"
            tail = "\n".join(log.read_text(errors="replace").splitlines()[-40:]) if log.is_file() else ""
            raise BuildError(f"{BUILD_ERROR_MARKER}: {toplevel} did not build ({error})\n{tail}") from None
        stamp.write_text(text.hexdigest())
    return build_dir


def _prepend_path(directory: Path) -> None:
    text = str(directory)
    if text not in sys.path:
        sys.path.insert(0, text)
