#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge and check line, branch and cover-point coverage
# =============================================================================

import re
import subprocess
import sys
from pathlib import Path

import yaml
from cocotb_coverage.coverage import merge_coverage

ROOT = Path(__file__).resolve().parents[1]
DATA = ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
LIMIT = 90.0


def fail(text):
    sys.exit(f"coverage: FAIL {text}")


def read_exclusions():
    """line FILE FIRST[-LAST] REASON, or point NAME.BIN REASON; a reason is required."""
    lines, points = [], {}
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        fields = text.split(None, 3)
        if not fields or fields[0].startswith("#"):
            continue
        if fields[0] == "line" and len(fields) == 4 and re.fullmatch(r"\d+(-\d+)?", fields[2]):
            first, _, last = fields[2].partition("-")
            lines.append([fields[1], int(first), int(last or first), 0])
        elif fields[0] == "point" and len(fields) >= 3:
            points[fields[1]] = " ".join(fields[2:])
        else:
            fail(f"{EXCLUSIONS.name}:{number}: unparsed line {text!r}")
    return lines, points


def ranges(numbers):
    groups = []
    for number in sorted(numbers):
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in groups)


def line_coverage(excluded):
    data = sorted((DATA / "lines").glob("*.dat"))
    if not data:
        fail(f"no line coverage data in {DATA / 'lines'}; run make test COVERAGE=1")
    merged, info = DATA / "merged.dat", DATA / "merged.info"
    subprocess.run(["verilator_coverage", "--write", merged, *data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
    subprocess.run(["verilator_coverage", "--annotate", DATA / "annotated", "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)

    # lines from the lcov records, hit when any record of the line is hit
    files, source = {}, None
    for text in info.read_text().splitlines():
        kind, _, value = text.partition(":")
        if kind == "SF":
            source = Path(value).resolve().relative_to(ROOT).as_posix()
            files.setdefault(source, ({}, {}))
        elif kind == "DA":
            line, count = map(int, value.split(",")[:2])
            files[source][0][line] = files[source][0].get(line, False) or count > 0
        elif kind not in ("TN", "BRDA", "BRF", "BRH", "LF", "LH", "FNF", "FNH") and text != "end_of_record":
            fail(f"unparsed line in {info.name}: {text!r}")

    # branch arms are the points of type branch, one per file, line, column
    # and arm whatever the hierarchy of the simulator that counted them
    for text in merged.read_text().splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            if not text.startswith("#"):
                fail(f"unparsed line in {merged.name}: {text!r}")
            continue
        point = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:])
        if point["t"] == "branch":
            source = Path(point["f"]).resolve().relative_to(ROOT).as_posix()
            key = (int(point["l"]), f"{point['n']}.{point['o']}")
            arms = files.setdefault(source, ({}, {}))[1]
            arms[key] = arms.get(key, False) or int(match.group(2)) > 0

    totals = {"lines": [0, 0], "branches": [0, 0]}
    holes = []
    for source, (lines, branches) in sorted(files.items()):
        if not source.startswith("rtl/"):
            continue

        def kept(line):
            for rule in excluded:
                if rule[0] == source and rule[1] <= line <= rule[2]:
                    rule[3] += 1
                    return False
            return True

        lines = {line: seen for line, seen in lines.items() if kept(line)}
        branches = {key: seen for key, seen in branches.items() if kept(key[0])}
        totals["lines"][0] += sum(lines.values())
        totals["lines"][1] += len(lines)
        totals["branches"][0] += sum(branches.values())
        totals["branches"][1] += len(branches)
        missed = {line for line, seen in lines.items() if not seen}
        missed |= {key[0] for key, seen in branches.items() if not seen}
        if missed:
            holes.append(f"  {source}: {ranges(missed)}")

    for rule in excluded:
        if not rule[3]:
            fail(f"exclusion {rule[0]} {rule[1]}-{rule[2]} matches no coverage point")
    return totals, holes


def point_coverage(unreachable):
    data = sorted((DATA / "points").glob("*.yml"))
    if not data:
        fail(f"no cover-point data in {DATA / 'points'}; run make test COVERAGE=1")
    merged = DATA / "points.yml"
    merge_coverage(lambda text: None, str(merged), *map(str, data))
    database = yaml.safe_load(merged.read_text())

    missed, seen = [], set()
    for name, item in sorted(database.items()):
        for bin_name, hits in item.get("bins:_hits", {}).items():
            full = f"{name}.{bin_name}"
            seen.add(full)
            if hits == 0 and full not in unreachable:
                missed.append(full)
            if hits and full in unreachable:
                fail(f"cover point {full} is listed as unreachable but was hit {hits} times")
    for full in sorted(set(unreachable) - seen):
        fail(f"unreachable cover point {full} is not defined")
    return len(seen), missed


def main():
    excluded, unreachable = read_exclusions()
    totals, holes = line_coverage(excluded)
    failed = False
    for kind, (hit, total) in totals.items():
        percent = 100.0 * hit / total if total else 0.0
        print(f"coverage: {kind:8} {percent:6.2f} % ({hit} of {total}, RTL only, {len(excluded)} exclusions)")
        failed |= percent < LIMIT
    if holes:
        print("coverage: lines or branches not covered (annotated sources in build/coverage/annotated):")
        print("\n".join(holes))

    bins, missed = point_coverage(unreachable)
    print(f"coverage: points   {bins - len(missed) - len(unreachable)} of {bins} bins hit, "
          f"{len(unreachable)} unreachable, {len(missed)} missed")
    for full in missed:
        print(f"coverage: cover point not hit: {full}")
    if failed or missed:
        fail(f"a figure is under {LIMIT:.0f} % or a cover point is not hit")
    print("coverage: PASS")


if __name__ == "__main__":
    main()
