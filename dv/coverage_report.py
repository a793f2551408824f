#!/usr/bin/env python3
"""Merges the coverage of every bench run and reports line and branch coverage of rtl/ and the cover points.

Code under `ifndef SYNTHESIS (assertions and backdoors) is left out, because its points are the
failure actions of assertions, which must never be hit. Other waived points are listed in
dv/coverage_waivers.txt as "file line reason"; a waiver without a reason, or one that matches no
point, fails the report.

A figure under the least percentage, or a cover point that no run reached, fails the report unless
dv/known_issues.txt lists it under the bench name "coverage" (test "lines", "branches" or the cover
point's name), in which case it is printed as MISSED and the report passes. Missing or unreadable
coverage data fails the report in every case.
"""

import argparse
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))

import benchlib  # noqa: E402

COVERAGE_DIR = ROOT / "build" / "cov"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"


class ReportError(Exception):
    """Coverage data that is missing or cannot be read."""


def read_waivers():
    waivers = {}
    if not WAIVERS.exists():
        return waivers
    for number, line in enumerate(WAIVERS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3 or not words[1].isdigit():
            raise ReportError(f"{WAIVERS}:{number}: want 'file line reason', got {line!r}")
        waivers[(str((ROOT / words[0]).resolve()), int(words[1]))] = words[2]
    return waivers


def simulation_only_lines(source):
    """Line numbers inside `ifndef SYNTHESIS blocks of one file."""
    inside = set()
    depth = 0
    simulation_depth = None
    for number, line in enumerate(Path(source).read_text().splitlines(), 1):
        words = line.split()
        directive = words[0] if words else ""
        if directive in ("`ifdef", "`ifndef"):
            depth += 1
            if directive == "`ifndef" and len(words) > 1 and words[1] == "SYNTHESIS" and simulation_depth is None:
                simulation_depth = depth
        elif directive == "`endif":
            if simulation_depth == depth:
                simulation_depth = None
                inside.add(number)
            depth -= 1
        if simulation_depth is not None:
            inside.add(number)
    return inside


def parse_points(path):
    """Hit counts of the line, branch and user points of a Verilator coverage file.

    A module built into several benches or instances has its points once per hierarchy, so points
    are merged by file, line, column, type and name, and a point counts as hit when any instance hit
    it. A line of the file that cannot be read, or a point of an unknown type, is an error.
    """
    points = {"line": defaultdict(int), "branch": defaultdict(int), "user": defaultdict(int)}
    for number, entry in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if entry.startswith("#") or not entry.strip():
            continue
        if not entry.startswith("C '") or "' " not in entry:
            raise ReportError(f"{path}:{number}: cannot read {entry[:80]!r}")
        body, count = entry[3:].rsplit("' ", 1)
        fields = {}
        for pair in body.split("\x01"):
            if "\x02" in pair:
                key, value = pair.split("\x02", 1)
                fields[key] = value
        kind = fields.get("t")
        if kind not in points or not all(key in fields for key in "flno") or not count.strip().isdigit():
            raise ReportError(f"{path}:{number}: a point without file, line, column, name or count, or of type {kind!r}")
        source = str(Path(fields["f"]).resolve())
        key = (source, int(fields["l"]), fields["n"], fields["o"], spanned_lines(fields, path, number))
        points[kind][key] += int(count)
    return points


def spanned_lines(fields, path, number):
    """The source lines of a point, from its span (for example "148-150") or its own line."""
    span = fields.get("S", fields["l"])
    lines = []
    try:
        for part in span.split(","):
            first, _, last = part.partition("-")
            lines.extend(range(int(first), int(last or first) + 1))
    except ValueError:
        raise ReportError(f"{path}:{number}: cannot read the span {span!r}") from None
    return tuple(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--min", type=float, default=90.0, help="least line and branch coverage in percent")
    arguments = parser.parse_args()

    data = sorted(COVERAGE_DIR.glob("*/runs/*/coverage.dat"))
    if not data:
        raise ReportError(f"no coverage data under {COVERAGE_DIR}; run the benches with COVERAGE=1")
    merged = COVERAGE_DIR / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(COVERAGE_DIR / "annotated"), "--annotate-min", "1", str(merged)],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    parsed = parse_points(merged)
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(dict)
    # A line counts as run when any line or branch point whose span holds it was hit
    for (source, _, _, _, spanned), count in [*parsed["line"].items(), *parsed["branch"].items()]:
        for line in spanned:
            lines[source][line] += count
    # Branches are the arms of every if and conditional operator, and every case item
    for (source, line, column, name, _), count in parsed["branch"].items():
        branches[source][(line, column, name)] = count
    for (source, line, column, name, _), count in parsed["line"].items():
        if name == "case":
            branches[source][(line, column, name)] = count
    points = defaultdict(int)
    for (source, _, _, name, _), count in parsed["user"].items():
        points[(Path(source).name, name)] += count
    waivers = read_waivers()
    issues = {test: reason for (bench, test), reason in benchlib.known_issues().items() if bench == "coverage"}
    used_waivers = set()
    rtl = str((ROOT / "rtl").resolve())
    totals = {"lines": [0, 0], "branches": [0, 0]}
    print(f"{'file':40} {'lines':>14} {'branches':>14}")
    for source in sorted(set(lines) | set(branches)):
        if not source.startswith(rtl + "/"):
            continue
        excluded = simulation_only_lines(source)
        counts = {}
        for kind, entries in (("lines", lines[source]), ("branches", branches[source])):
            hit = total = 0
            for key, count in entries.items():
                number = key if kind == "lines" else key[0]
                if number in excluded:
                    continue
                if (source, number) in waivers:
                    used_waivers.add((source, number))
                    continue
                total += 1
                hit += int(count > 0)
            counts[kind] = (hit, total)
            totals[kind][0] += hit
            totals[kind][1] += total
        print(
            f"{Path(source).name:40} {counts['lines'][0]:6}/{counts['lines'][1]:<7} "
            f"{counts['branches'][0]:6}/{counts['branches'][1]:<7}"
        )

    failed = False
    print()
    for kind, (hit, total) in totals.items():
        if total == 0:
            print(f"FAIL: no {kind} of rtl/ were instrumented")
            failed = True
            continue
        percent = 100.0 * hit / total
        if percent >= arguments.min:
            verdict = "met" + (" (known issue no longer seen)" if kind in issues else "")
        elif kind in issues:
            verdict = "MISSED (known issue)"
        else:
            verdict = "MISSED"
            failed = True
        print(f"{kind:9} {hit}/{total} = {percent:.1f}% against {arguments.min:.0f}%: {verdict}")
    for unused in sorted(set(waivers) - used_waivers):
        print(f"FAIL: waiver {unused[0]}:{unused[1]} matches no coverage point")
        failed = True

    print()
    if not points:
        print("FAIL: the runs hold no cover points")
        failed = True
    reached = sum(1 for count in points.values() if count > 0)
    print(f"cover points: {reached} of {len(points)} reached")
    for (source, name), count in sorted(points.items()):
        if count > 0:
            verdict = "reached" + (" (known issue no longer seen)" if name in issues else "")
        elif name in issues:
            verdict = "NOT REACHED (known issue)"
        else:
            verdict = "NOT REACHED"
            failed = True
        print(f"  {source:32} {name:34} {count:10}  {verdict}")
    print(f"annotated sources: {COVERAGE_DIR / 'annotated'}")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, benchlib.BenchError, subprocess.CalledProcessError) as error:
        print(f"FAIL: {error}")
        sys.exit(1)
