#!/usr/bin/env python3
"""Merges the coverage of every bench run and reports line and branch coverage of the RTL in rtl/.

Code under `ifndef SYNTHESIS (assertions and backdoors) is left out, because its points are the
failure actions of assertions, which must never be hit. Other waived points are listed in
dv/coverage_waivers.txt as "file line reason"; a waiver without a reason, or one that matches no
point, fails the report.
"""

import argparse
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COVERAGE_DIR = ROOT / "build" / "cov"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"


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
            raise SystemExit(f"{WAIVERS}:{number}: want 'file line reason', got {line!r}")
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


def parse_info(path):
    """Line and branch hit counts per source file from an lcov file."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for entry in path.read_text().splitlines():
        if entry.startswith("SF:"):
            source = str(Path(entry[3:]).resolve())
        elif entry.startswith("DA:"):
            number, count = entry[3:].split(",")[:2]
            lines[source][int(number)] = max(lines[source].get(int(number), 0), int(count))
        elif entry.startswith("BRDA:"):
            number, block, branch, count = entry[5:].split(",")
            key = (int(number), block, branch, len(branches[source]))
            branches[source][key] = 0 if count == "-" else int(count)
    return lines, branches


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--min", type=float, default=90.0, help="least line and branch coverage in percent")
    arguments = parser.parse_args()

    data = sorted(COVERAGE_DIR.glob("*/runs/*/coverage.dat"))
    if not data:
        raise SystemExit(f"no coverage data under {COVERAGE_DIR}; run the benches with COVERAGE=1")
    merged = COVERAGE_DIR / "merged.dat"
    info = COVERAGE_DIR / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(COVERAGE_DIR / "annotated"), "--annotate-min", "1", str(merged)],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    lines, branches = parse_info(info)
    waivers = read_waivers()
    used_waivers = set()
    rtl = str((ROOT / "rtl").resolve())
    totals = {"lines": [0, 0], "branches": [0, 0]}
    print(f"{'file':40} {'lines':>14} {'branches':>14}")
    for source in sorted(set(lines) | set(branches)):
        if not source.startswith(rtl + "/"):
            continue
        excluded = simulation_only_lines(source)
        counts = {}
        for kind, points in (("lines", lines[source]), ("branches", branches[source])):
            hit = total = 0
            for key, count in points.items():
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
    for kind, (hit, total) in totals.items():
        if total == 0:
            print(f"FAIL: no {kind} of rtl/ were instrumented")
            failed = True
            continue
        percent = 100.0 * hit / total
        verdict = "ok" if percent >= arguments.min else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{verdict}: {kind} {hit}/{total} = {percent:.1f}% (least {arguments.min:.0f}%)")
    for unused in sorted(set(waivers) - used_waivers):
        print(f"FAIL: waiver {unused[0]}:{unused[1]} matches no coverage point")
        failed = True
    print(f"annotated sources: {COVERAGE_DIR / 'annotated'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
