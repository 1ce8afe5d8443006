#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================

"""usage: mutants.py draw UNIT COUNT SEED [SINCE] | mutants.py run [ID ...]"""

import os
import re
import shutil
import signal
import subprocess
import sys
import zlib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path
from xml.etree import ElementTree

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "file", "line", "old_text", "new_text", "test", "note"]
COPIED = ["rtl", "dv", "include", "pytest.ini", "pyproject.toml", "setup.cfg", "conftest.py"]
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "1200"))
JOBS = int(os.environ.get("MUTANT_JOBS", "2"))
BUILD_ERROR_MARKER = "pmc-build-error"

# ---- Operators ------------------------------------------------------------------

# Name, pattern, replacement of the matched text
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-one-to-zero", r"(?<=\+ )1(?![\d'])|(?<=\+)1(?![\d'])", "0"),
    ("add-to-sub", r"(?<!\+)\+(?![+:=])", "-"),
    ("sub-to-add", r"(?<!-)-(?![-:>=])", "+"),
    ("and-to-or", r"(?<![&])&(?![&=])", "|"),
    ("or-to-and", r"(?<![|])\|(?![|=-])", "&"),
    ("land-to-lor", r"&&", "||"),
    ("lor-to-land", r"\|\|", "&&"),
    ("drop-not", r"~(?![&|^])", ""),
    ("drop-logical-not", r"!(?!=)", ""),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
]
SKIPPED = re.compile(
    r"^\s*(`|module\b|endmodule|import\b|package\b|parameter\b|localparam\b|typedef\b"
    r"|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|genvar\b|for\b"
    r"|always_ff\b|always_comb\b|always\b|initial\b|function\b|task\b|\)|\w+(::\w+)?\s+\w+\s*;)"
)
CONTROL = re.compile(r"\b(if|case|unique|priority)\b|state|enable|valid|ready")

def faults(code):
    """Yield (operator, start, end, replacement) for every fault that fits code."""
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            # Arithmetic inside a select changes a width, not the logic
            inside_select = code.count("[", 0, match.start()) > code.count("]", 0, match.start())
            if not (name in ("add-to-sub", "sub-to-add") and inside_select):
                yield name, match.start(), match.end(), replacement
    condition = re.search(r"\bif\s*\(", code)
    if condition:
        depth = 0
        for index in range(condition.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                yield "condition-false", condition.end(), index, "1'b0"
                break
    question = code.find("?")
    if question > 0 and code.count("?") == 1:
        tail = re.match(r"\s*([^:;]+?)\s*:(?!:)\s*([^:;]+?)\s*;", code[question + 1:])
        if tail and tail.group(1).count("(") == tail.group(1).count(")") \
                and tail.group(2).count("(") == tail.group(2).count(")"):
            end = question + 1 + tail.end() - 1
            yield "swap-ternary", question, end, f"? {tail.group(2)} : {tail.group(1)}"

def unique_edit(line, start, end, replacement):
    """Widen [start, end) to whole tokens until its text occurs once on the line."""
    first, last = start, end
    while first > 0 and not line[first - 1].isspace():
        first -= 1
    while last < len(line) and not line[last].isspace():
        last += 1
    if not re.search(r"\w", line[first:last]):
        left, right = re.search(r"\S*\s*$", line[:first]), re.match(r"\s*\S*", line[last:])
        first, last = left.start(), last + right.end()
    while line.count(line[first:last].strip()) > 1 and (first > 0 or last < len(line)):
        first, last = max(first - 1, 0), min(last + 1, len(line))
    return line[first:last].strip(), (line[first:start] + replacement + line[end:last]).strip()

# ---- Draw -----------------------------------------------------------------------

def logic_lines(unit):
    lines = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        in_comment = False
        guarded = 0
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            code = line.split("//", 1)[0]
            if in_comment or code.strip().startswith("/*"):
                in_comment = "*/" not in code
                continue
            # Checks under `ifndef SYNTHESIS or `ifdef FORMAL are not RTL
            if guarded:
                guarded += 1 if re.match(r"\s*`if", code) else 0
                guarded -= 1 if re.match(r"\s*`endif", code) else 0
                continue
            if re.match(r"\s*`(ifndef\s+SYNTHESIS|ifdef\s+FORMAL)\b", code):
                guarded = 1
                continue
            # Reset branches are left alone, because a flop without its reset is no design
            if not code.strip() or SKIPPED.match(code) or "rst_n" in code or not any(faults(code)):
                continue
            lines.append((path.relative_to(ROOT).as_posix(), number, line, code))
    return lines

def shuffled(items, seed):
    text = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"],
                            input=text, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]

def changed_lines(unit, since):
    """(file, line) of every line of rtl/UNIT added or changed since the git revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", f"rtl/{unit}"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed, file = set(), None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            file = line[6:] if line.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and file:
            first, length = int(hunk.group(1)), int(hunk.group(2) or "1")
            changed.update((file, number) for number in range(first, first + length))
    return changed

def draw(unit, count, seed, since=None):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [entry for entry in logic_lines(unit) if entry[:2] not in taken]
    # A later draw for a change takes its lines from what the change touched
    if since:
        changed = changed_lines(unit, since)
        pool = [entry for entry in pool if entry[:2] in changed]
    control = shuffled([e for e in pool if CONTROL.search(e[3])], seed)
    data = shuffled([e for e in pool if not CONTROL.search(e[3])], seed)
    wanted_control = min(len(control), max((count + 1) // 2, count - len(data)))
    picks = [(e, "control") for e in control[:wanted_control]]
    picks += [(e, "data") for e in data[:count - wanted_control]]
    if len(picks) < count:
        sys.exit(f"mutants: only {len(picks)} candidate lines in rtl/{unit}")

    numbers = [int(row["id"].split("-")[-1]) for row in rows if row["id"].startswith(f"{unit}-")]
    print("\t".join(COLUMNS))
    for offset, ((file, number, line, code), kind) in enumerate(picks, start=max(numbers, default=0) + 1):
        options = list(faults(code))
        operator, start, end, replacement = options[zlib.crc32(f"{seed}:{file}:{number}".encode()) % len(options)]
        old, new = unique_edit(line, start, end, replacement)
        print("\t".join([f"{unit}-{offset:02d}", unit, file, str(number), old, new, "", f"{kind} {operator}"]))

# ---- Run ------------------------------------------------------------------------

def read_table():
    lines = [line for line in TABLE.read_text().splitlines() if line.strip()]
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"mutants: {TABLE} must start with the header {' '.join(COLUMNS)}")
    rows = []
    for line in lines[1:]:
        fields = line.split("\t")
        fields += [""] * (len(fields) == len(COLUMNS) - 1)
        if len(fields) != len(COLUMNS) or not fields[3].isdigit():
            sys.exit(f"mutants: malformed row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows

def make_copy(name):
    target = WORK / name
    shutil.rmtree(target, ignore_errors=True)
    target.mkdir(parents=True)
    for item in COPIED:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, target / item, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.is_file():
            shutil.copy2(source, target / item)
    return target

def run_pytest(copy, arguments, log, timeout):
    command = [sys.executable, "-m", "pytest", "-q", "-rf", "-p", "no:cacheprovider",
               "--rootdir", str(copy), *arguments]
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=copy, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"

def run_test(copy, test, log):
    code = run_pytest(copy, ["-x", test], log, TIMEOUT)
    if code == 1 and BUILD_ERROR_MARKER in Path(log).read_text(errors="replace"):
        return "build-error"
    return {0: "passed", 1: "failed", "timeout": "timeout"}.get(code, f"error-{code}")

def run_baseline(tests):
    """Run the tests once on the unchanged design and return each one's outcome."""
    copy = make_copy("base")
    report = WORK / "base.xml"
    report.unlink(missing_ok=True)
    arguments = ["-n", str(JOBS), "--dist", "load", "--maxschedchunk", "1", f"--junitxml={report}", *tests]
    code = run_pytest(copy, arguments, WORK / "base.log", TIMEOUT * len(tests))

    # A test that the report does not name has not run
    outcomes = dict.fromkeys(tests, "timeout" if code == "timeout" else "missing")
    cases = ElementTree.parse(report).getroot().iter("testcase") if report.is_file() else []
    for case in cases:
        test = case.get("classname", "").replace(".", "/") + ".py::" + case.get("name", "")
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        if test in outcomes:
            outcomes[test] = "failed" if failed else "skipped" if skipped else "passed"
    return outcomes

def run_row(row, baseline):
    if not row["test"]:
        return "no-test"
    if baseline[row["test"]] != "passed":
        return f"baseline-{baseline[row['test']]}"
    copy = make_copy(row["id"])
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
    number = int(row["line"])
    if not row["file"].startswith("rtl/") or not 0 < number <= len(lines) \
            or lines[number - 1].count(row["old_text"]) != 1:
        return "apply-error"
    lines[number - 1] = lines[number - 1].replace(row["old_text"], row["new_text"])
    path.write_text("".join(lines))
    result = run_test(copy, row["test"], WORK / f"{row['id']}.log")
    return {"failed": "killed", "passed": "survived"}.get(result, result)

def run(ids):
    rows = read_table()
    if not rows:
        sys.exit("mutants: FAIL no mutant rows")
    waivers = [row["id"] for row in rows if row["note"].startswith("waived:")]
    if len(waivers) > 2:
        sys.exit(f"mutants: FAIL more than two waived rows ({' '.join(waivers)})")
    unknown = set(ids) - {row["id"] for row in rows}
    if unknown:
        sys.exit(f"mutants: unknown ids {' '.join(sorted(unknown))}")
    rows = [row for row in rows if not ids or row["id"] in ids]

    # Every test must pass on the unchanged design before it can kill anything.
    # The tests run in one session on one copy, as make test runs them, so a
    # simulator that several test files use is built once.
    tests = sorted({row["test"] for row in rows if row["test"]})

    # Each row builds its own simulator and most fail their test early, so the
    # C++ of every build is compiled without optimization (PMC_CXXFLAGS)
    os.environ.setdefault("PMC_CXXFLAGS", "-O0")
    baseline = run_baseline(tests) if tests else {}
    with ThreadPoolExecutor(JOBS) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, baseline), rows))

    failed = 0
    for row, outcome in zip(rows, outcomes):
        waived = outcome == "survived" and row["note"].startswith("waived:")
        failed += outcome != "killed" and not waived
        print(f"mutants: {row['id']:6} {outcome + (' (waived)' if waived else ''):22} {row['test']}")
    print(f"mutants: {len(rows) - failed} of {len(rows)} rows killed or waived")
    return 1 if failed else 0

if __name__ == "__main__":
    arguments = sys.argv[1:]
    if len(arguments) in (4, 5) and arguments[0] == "draw" and arguments[2].isdigit() and arguments[3].isdigit():
        draw(arguments[1], int(arguments[2]), int(arguments[3]), *arguments[4:])
    elif arguments and arguments[0] == "run":
        sys.exit(run(arguments[1:]))
    else:
        sys.exit(__doc__)
