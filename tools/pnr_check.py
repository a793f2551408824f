#!/usr/bin/env python3
"""Layout checks on a finished flow run: timing at both corners, router DRC, antennas and open nets."""

import json
import os
import re
import subprocess
import sys
from pathlib import Path

DESIGN = Path("asap7") / "bk_top" / "base"


def metric(metrics, name, failures):
    if name not in metrics:
        failures.append(f"metric {name} is missing")
        return None
    return metrics[name]


def main():
    work = Path(sys.argv[1]).resolve()
    logs = work / "logs" / DESIGN
    reports = work / "reports" / DESIGN
    results = work / "results" / DESIGN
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

    # Slack above is the worst over all scenes; both corners must have been timed
    finish_report = reports / "6_finish.rpt"
    text = finish_report.read_text() if finish_report.exists() else ""
    for corner in ("WC", "BC"):
        timed = f"Corner: {corner}" in text
        rows.append((f"corner {corner} in 6_finish.rpt", timed, "ok" if timed else "FAIL"))
        if not timed:
            failures.append(f"corner {corner} was not timed")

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

    for name, value, verdict in rows:
        print(f"{verdict:5} {name:45} {value}")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("layout checks passed" if not failures else "layout checks failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
