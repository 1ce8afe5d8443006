#!/usr/bin/env python3
# =============================================================================
# coverage.py : merge and check line, branch and cover-point coverage
# =============================================================================

import argparse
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

LINE_RULE = re.compile(r'line\s+(\S+)\s+((?:"[^"]+"\s+)+)(\S.*)')


def fail(text):
    sys.exit(f"coverage: FAIL {text}")


class LineRule:
    """Source lines of one file, each found by its text, excluded for one reason."""

    def __init__(self, source, texts, reason, where):
        self.source = source
        self.texts = texts
        self.reason = reason
        self.where = where
        self.lines = {}
        self.points = {}

    def resolve(self):
        """Line number of every text: the one line whose stripped text equals it, else the one that contains it."""
        path = ROOT / self.source
        if not path.is_file():
            fail(f"{self.where}: {self.source} not found")
        source_lines = path.read_text().splitlines()
        for text in self.texts:
            found = [n for n, line in enumerate(source_lines, start=1) if line.strip() == text]
            found = found or [n for n, line in enumerate(source_lines, start=1) if text in line]
            if not found:
                fail(f'{self.where}: "{text}" is no longer in {self.source}')
            if len(found) > 1:
                fail(f'{self.where}: "{text}" matches lines {ranges(found)} of {self.source}, give a unique text')
            self.lines[found[0]] = text
            self.points[found[0]] = [0, 0]

    def claims(self, source, line, seen):
        if source != self.source or line not in self.lines:
            return False
        self.points[line][0] += 1
        self.points[line][1] += bool(seen)
        return True

    def problems(self):
        """Every text must exclude a point, and a point that was missed, or the exclusion is stale."""
        found = []
        for line, (count, hit) in sorted(self.points.items()):
            label = f'{self.where}: "{self.lines[line]}" (line {line} of {self.source})'
            if not count:
                found.append(f"{label} matches no coverage point")
            elif hit == count:
                found.append(f"{label} excludes only covered points, so the exclusion is stale")
        return found


def read_exclusions():
    """line FILE "TEXT" ["TEXT" ...] REASON, or point NAME.BIN REASON; a reason is required."""
    lines, points = [], {}
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        fields = text.split(None, 2)
        where = f"{EXCLUSIONS.name}:{number}"
        if not fields or fields[0].startswith("#"):
            continue
        match = LINE_RULE.fullmatch(text.strip())
        if fields[0] == "line" and match:
            texts = re.findall(r'"([^"]+)"', match.group(2))
            lines.append(LineRule(match.group(1), [t.strip() for t in texts], match.group(3), where))
        elif fields[0] == "point" and len(fields) >= 3:
            points[fields[1]] = fields[2]
        else:
            fail(f"{where}: unparsed line {text!r}")
    for rule in lines:
        rule.resolve()
    return lines, points


def ranges(numbers):
    groups = []
    for number in sorted(numbers):
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in groups)


def line_coverage(data_root, excluded):
    data = sorted((data_root / "lines").glob("*.dat"))
    if not data:
        fail(f"no line coverage data in {data_root / 'lines'}; run make test COVERAGE=1")
    merged, info = data_root / "merged.dat", data_root / "merged.info"
    subprocess.run(["verilator_coverage", "--write", merged, *data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True)
    subprocess.run(["verilator_coverage", "--annotate", data_root / "annotated", "--annotate-min", "1", merged],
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

        def kept(line, seen):
            return not any(rule.claims(source, line, seen) for rule in excluded)

        lines = {line: seen for line, seen in lines.items() if kept(line, seen)}
        branches = {key: seen for key, seen in branches.items() if kept(key[0], seen)}
        totals["lines"][0] += sum(lines.values())
        totals["lines"][1] += len(lines)
        totals["branches"][0] += sum(branches.values())
        totals["branches"][1] += len(branches)
        missed = {line for line, seen in lines.items() if not seen}
        missed |= {key[0] for key, seen in branches.items() if not seen}
        if missed:
            holes.append(f"  {source}: {ranges(missed)}")

    return totals, holes


def point_coverage(data_root, unreachable):
    data = sorted((data_root / "points").glob("*.yml"))
    if not data:
        fail(f"no cover-point data in {data_root / 'points'}; run make test COVERAGE=1")
    merged = data_root / "points.yml"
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
    parser = argparse.ArgumentParser(description="line, branch and cover-point report")
    parser.add_argument("--data", type=Path, default=DATA,
                        help="folder holding lines/*.dat and points/*.yml (default build/coverage)")
    data_root = parser.parse_args().data.resolve()
    excluded, unreachable = read_exclusions()
    totals, holes = line_coverage(data_root, excluded)
    failed = False
    for kind, (hit, total) in totals.items():
        percent = 100.0 * hit / total if total else 0.0
        print(f"coverage: {kind:8} {percent:6.2f} % ({hit} of {total}, RTL only, "
              f"{sum(len(rule.lines) for rule in excluded)} lines excluded)")
        failed |= percent < LIMIT
    if holes:
        print(f"coverage: lines or branches not covered (annotated sources in {data_root / 'annotated'}):")
        print("\n".join(holes))

    bins, missed = point_coverage(data_root, unreachable)
    print(f"coverage: points   {bins - len(missed) - len(unreachable)} of {bins} bins hit, "
          f"{len(unreachable)} unreachable, {len(missed)} missed")
    for full in missed:
        print(f"coverage: cover point not hit: {full}")
    stale = [problem for rule in excluded for problem in rule.problems()]
    for problem in stale:
        print(f"coverage: exclusion {problem}")
    if stale:
        fail(f"{len(stale)} line exclusions are stale or match nothing")
    if failed or missed:
        fail(f"a figure is under {LIMIT:.0f} % or a cover point is not hit")
    print("coverage: PASS")


if __name__ == "__main__":
    main()
