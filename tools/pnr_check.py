#!/usr/bin/env python3
"""Layout checks on a finished flow run: timing at both corners, router DRC, antennas and open nets.

Usage: pnr_check.py WORK_DIR UNIT
"""

import json
import os
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

def metric(metrics, name, failures):
    if name not in metrics:
        failures.append(f"metric {name} is missing")
        return None
    return metrics[name]


def main():
    work = Path(sys.argv[1]).resolve()
    design = Path("asap7") / sys.argv[2] / "base"
    logs = work / "logs" / design
    reports = work / "reports" / design
    results = work / "results" / design
    failures = []
    rows = []

    def read_json(path):
        if not path.exists():
            failures.append(f"{path} is missing")
            return {}
        return json.loads(path.read_text())

    finish = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    limits = [
        (finish, "finish__timing__setup__ws", lambda value: value >= 0),
        (finish, "finish__timing__hold__ws", lambda value: value >= 0),
        (finish, "finish__timing__setup__tns", lambda value: value == 0),
        (finish, "finish__timing__hold__tns", lambda value: value == 0),
        (route, "detailedroute__route__drc_errors", lambda value: value == 0),
        (route, "detailedroute__antenna__violating__nets", lambda value: value == 0),
    ]
    for metrics, name, passes in limits:
        value = metric(metrics, name, failures)
        if value is None:
            continue
        rows.append((name, value, "ok" if passes(value) else "FAIL"))
        if not passes(value):
            failures.append(f"{name} = {value}")

    # Where the router's violations are, by kind and layer
    drc_report = reports / "5_route_drc.rpt"
    if route.get("detailedroute__route__drc_errors") and drc_report.exists():
        kinds = Counter()
        kind = None
        for line in drc_report.read_text().splitlines():
            found = re.match(r"violation type: (.+)", line.strip())
            if found:
                kind = found.group(1)
                continue
            found = re.search(r"on Layer (\S+)", line)
            if found:
                kinds[(kind, found.group(1))] += 1
        for (kind, layer), count in kinds.most_common():
            rows.append((f"router violations: {kind} on {layer}", count, "info"))

    # Slack of each corner, written by the flow's final report hook
    corner_report = reports / "corner_slack.rpt"
    corners = {}
    if corner_report.exists():
        for line in corner_report.read_text().splitlines():
            found = re.fullmatch(r"corner (\S+) setup (\S+) hold (\S+)", line.strip())
            if not found:
                failures.append(f"unparsed line in {corner_report}: {line!r}")
                continue
            corners[found.group(1)] = (float(found.group(2)), float(found.group(3)))
    else:
        failures.append(f"{corner_report} is missing")
    for corner in ("WC", "BC"):
        if corner not in corners:
            failures.append(f"corner {corner} was not timed")
            continue
        for kind, value in zip(("setup", "hold"), corners[corner]):
            verdict = "ok" if value >= 0 else "FAIL"
            rows.append((f"{corner} worst {kind} slack (ps)", f"{value:.1f}", verdict))
            if value < 0:
                failures.append(f"{corner} {kind} slack {value:.1f} ps")

    # Size
    for name in ("finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
                 "finish__design__instance__count__class:sequential_cell",
                 "finish__design__instance__count__macros", "finish__design__instance__area__macros"):
        value = metric(finish, name, failures)
        if value is not None:
            rows.append((name, value, "info"))

    # Open nets, counted on the final layout by the layout tool
    layout = results / "6_final.odb"
    script = Path(__file__).with_name("route_check.tcl")
    run = subprocess.run(
        ["laypnr", "-exit", "-no_init", "-no_splash", str(script)],
        env={**os.environ, "LAYOUT_DB": str(layout)},
        capture_output=True,
        text=True,
        check=False,
    )
    found = re.search(r"route_check: nets (\d+) unrouted (\d+)", run.stdout)
    if run.returncode != 0 or not found:
        failures.append(f"the open-net count did not run on {layout}:\n{run.stdout}{run.stderr}")
    else:
        unrouted = int(found.group(2))
        rows.append(("unrouted signal nets", f"{unrouted} of {found.group(1)}", "ok" if unrouted == 0 else "FAIL"))
        if unrouted:
            failures.append(f"{unrouted} signal nets are not routed")

    lines = [f"{verdict:5} {name:55} {value}" for name, value, verdict in rows]
    lines += [f"FAIL: {failure}" for failure in failures]
    (work / "layout_check.txt").write_text("\n".join(lines) + "\n")
    for line in lines[: len(rows)]:
        print(line)
    for failure in failures:
        print(f"FAIL: {failure}")
    print("layout checks passed" if not failures else "layout checks failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
