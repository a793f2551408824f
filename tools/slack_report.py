#!/usr/bin/env python3
"""Slack histogram and endpoint groups from a full-size synthesis log of gatesyn.

Usage: slack_report.py SYNTH_LOG OUT_FILE [BIN_PS]

The log must hold the FLOW-040 note, the report_estimate paths and the endpoint list that synth.tcl
prints between BEGIN ENDPOINTS and END ENDPOINTS. A missing part or an endpoint line that does not
parse fails the run.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

LIMIT_PS = 100.0
NEAR_PS = 50.0

LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?),")
VERDICT = re.compile(r"\[FLOW-040\].*the clock of ([0-9.]+) ps is (met|missed) (?:with|by) ([0-9.]+) ps")
MODULE = re.compile(r"^Module (\S+): period ([0-9.]+)")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[0-9.]+), arrives at (-?[0-9.]+), "
    r"is needed at (-?[0-9.]+), slack (-?[0-9.]+)"
)
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")

# Instances of bk_top and the units kept inside them
UNITS = {
    "u_fe": "bk_fe",
    "u_host": "bk_host_regs",
    "u_corr": "bk_corr",
    "u_loop": "bk_loop",
    "u_lock": "bk_lock",
    "u_integ": "bk_integ",
    "u_meas": "bk_meas",
    "u_dma": "bk_host_dma",
    "u_snap": "bk_snap",
    "u_acq": "bk_acq",
    "u_acqq": "bk_acqq",
}
INNER_UNITS = {("bk_corr", "u_code"): "bk_code"}


def register_group(pin):
    """Register, macro pin or port name without bit index, cell suffix and register pin."""
    name = pin
    if "$_" in name:
        name = re.sub(r"/[A-Za-z0-9_]+$", "", name)
        name = re.sub(r"\$_[A-Za-z0-9_]+_$", "", name)
    name = re.sub(r"\[\d+\]$", "", name)
    return re.sub(r"(\bg_[A-Za-z0-9_]+)\[\d+\]", r"\1[*]", name)


def split_unit(name):
    """Unit of a hierarchical name at bk_top ('/' between kept modules), and the name inside it."""
    parts = name.split("/")
    if len(parts) == 1 or parts[0] not in UNITS:
        return "bk_top", name
    unit = UNITS[parts[0]]
    rest = parts[1:]
    if len(rest) > 1 and (unit, rest[0]) in INNER_UNITS:
        unit = INNER_UNITS[(unit, rest[0])]
        rest = rest[1:]
    return unit, "/".join(rest)


def read_log(text):
    verdict = None
    latest = None
    estimates = []
    endpoints = []
    module = None
    inside = False
    seen_begin = seen_end = False
    bad = []
    for line in text.splitlines():
        if line.startswith("BEGIN ENDPOINTS"):
            inside = seen_begin = True
            continue
        if line.startswith("END ENDPOINTS"):
            inside = False
            seen_end = True
            continue
        if inside:
            found = ENDPOINT.match(line)
            if found:
                endpoints.append((found.group(3), found.group(1), float(found.group(2))))
            elif line.strip():
                bad.append(line)
            continue
        found = LATEST.search(line)
        if found:
            latest = (found.group(1), found.group(2))
            continue
        found = VERDICT.search(line)
        if found:
            slack = float(found.group(3))
            verdict = (float(found.group(1)), slack if found.group(2) == "met" else -slack)
            continue
        found = MODULE.match(line)
        if found:
            module = found.group(1)
            continue
        found = ESTIMATE_PATH.match(line)
        if found and module is not None:
            estimates.append((module, found.group(1), found.group(2), float(found.group(6))))
    return verdict, latest, estimates, endpoints, (seen_begin and seen_end), bad


def histogram(slacks, bin_ps):
    counts = defaultdict(int)
    for slack in slacks:
        counts[int((slack // bin_ps) * bin_ps)] += 1
    lines = []
    if counts:
        width = max(counts.values())
        for low in range(min(counts), int(LIMIT_PS), int(bin_ps)):
            count = counts.get(low, 0)
            bar = "#" * (0 if count == 0 else max(1, round(60 * count / width)))
            lines.append(f"  [{low:7d}, {low + int(bin_ps):7d})  {count:7d}  {bar}")
    return lines


def grouped(rows):
    """rows: (unit, start group, end group, slack) -> worst first, one line per group."""
    groups = defaultdict(list)
    for unit, start, end, slack in rows:
        groups[(unit, start, end)].append(slack)
    ordered = sorted(groups.items(), key=lambda item: min(item[1]))
    return [
        f"  {unit:14s} {min(slacks):9.1f} {len(slacks):6d}  {start} -> {end}"
        for (unit, start, end), slacks in ordered
    ]


def main():
    if len(sys.argv) not in (3, 4):
        print(__doc__, file=sys.stderr)
        return 2
    log, out = Path(sys.argv[1]), Path(sys.argv[2])
    bin_ps = float(sys.argv[3]) if len(sys.argv) == 4 else 50.0
    verdict, latest, estimates, endpoints, complete, bad = read_log(log.read_text())

    failures = []
    if verdict is None:
        failures.append("no FLOW-040 verdict")
    if not estimates:
        failures.append("no report_estimate paths")
    if not complete:
        failures.append("no complete endpoint list (BEGIN/END ENDPOINTS)")
    for line in bad[:5]:
        failures.append(f"endpoint line not understood: {line.strip()}")
    if failures:
        for failure in failures:
            print(f"FAIL: {failure} in {log}", file=sys.stderr)
        return 1

    text = [f"Clock verdict (FLOW-040): period {verdict[0]:.1f} ps, slack {verdict[1]:.1f} ps"]
    if latest is not None:
        text.append(f"  latest path of the whole (FLOW-046): {latest[0]} -> {latest[1]}")
    text.append("")

    # The estimate of the layout, by module
    near = [row for row in estimates if row[3] < LIMIT_PS]
    worst = min(estimates, key=lambda row: row[3])
    text.append(f"Estimate paths (report_estimate): {len(estimates)} listed, {len(near)} below "
                f"{LIMIT_PS:.0f} ps, {sum(1 for row in estimates if row[3] < NEAR_PS)} below "
                f"{NEAR_PS:.0f} ps")
    text.append(f"  worst {worst[3]:.1f} ps in {worst[0]}, {worst[1]} -> {worst[2]}")
    text.append(f"Histogram of the estimate paths below {LIMIT_PS:.0f} ps, bins of {bin_ps:.0f} ps")
    text += histogram([row[3] for row in near], bin_ps)
    text.append(f"  {'module':14s} {'worst':>9s} {'paths':>6s}  start -> end")
    text += grouped((module, register_group(start), register_group(end), slack)
                    for module, start, end, slack in near)
    text.append("")

    # Every endpoint below the limit, before repair
    slacks = [slack for _, _, slack in endpoints]
    text.append(f"Endpoints before repair (report_checks): {len(endpoints)} below {LIMIT_PS:.0f} ps, "
                f"{sum(1 for slack in slacks if slack < NEAR_PS)} below {NEAR_PS:.0f} ps, "
                f"{sum(1 for slack in slacks if slack < 0)} negative")
    if endpoints:
        text.append(f"  worst {min(slacks):.1f} ps")
    text.append(f"Histogram, bins of {bin_ps:.0f} ps (lower bound included)")
    text += histogram(slacks, bin_ps)
    text.append("")
    text.append("Endpoints before repair by unit")
    by_unit = defaultdict(list)
    for _, end, slack in endpoints:
        by_unit[split_unit(register_group(end))[0]].append(slack)
    for unit, values in sorted(by_unit.items(), key=lambda item: min(item[1])):
        text.append(f"  {unit:14s} {min(values):9.1f} {len(values):6d}")
    text.append("")
    text.append("Endpoints before repair by start and end register group")
    text.append(f"  {'unit':14s} {'worst':>9s} {'ends':>6s}  start -> end")
    rows = []
    for start, end, slack in endpoints:
        unit, end_name = split_unit(register_group(end))
        start_unit, start_name = split_unit(register_group(start))
        start_label = start_name if start_unit == unit else f"{start_unit}:{start_name}"
        rows.append((unit, start_label, end_name, slack))
    text += grouped(rows)

    out.write_text("\n".join(text) + "\n")
    print(f"slack report in {out}: FLOW-040 slack {verdict[1]:.1f} ps, {len(near)} estimate paths and "
          f"{len(endpoints)} endpoints before repair below {LIMIT_PS:.0f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
