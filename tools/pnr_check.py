#!/usr/bin/env python3
"""Layout checks on a finished flow run: timing at both corners against the specified clocks and
port delays, router DRC, antennas and open nets.

Usage: pnr_check.py WORK_DIR UNIT
"""

import json
import os
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

# Clock periods of the specification in ps: the core at 572.88 MHz and the sample port at 20.46 MHz.
# The virtual clocks of the port delays must keep the period of their real clock.
SPECIFIED_PERIODS = {"clk": 1745.566, "fe_clk": 48875.855}
VIRTUAL_CLOCKS = {"clk_ports": "clk", "fe_clk_ports": "fe_clk"}


def metric(metrics, name, failures):
    if name not in metrics:
        failures.append(f"metric {name} is missing")
        return None
    return metrics[name]


def read_constraints(path, failures):
    """Clocks (name to period and sources) and clock ports of the final timing"""
    if not path.exists():
        failures.append(f"{path} is missing")
        return None
    clocks = {}
    ports = set()
    lines = path.read_text().splitlines()
    if not lines or lines[-1] != "end":
        failures.append(f"{path} is cut short (no end line)")
    for line in lines:
        found = re.fullmatch(r"clock (\S+) period (\S+) sources ?(.*)", line)
        if found:
            try:
                period = float(found.group(2))
            except ValueError:
                failures.append(f"unparsed period in {path}: {line!r}")
                continue
            clocks[found.group(1)] = (period, found.group(3).split())
            continue
        found = re.fullmatch(r"port (\S+)", line)
        if found:
            ports.add(found.group(1))
        elif line != "end":
            failures.append(f"unparsed line in {path}: {line!r}")
    return clocks, ports


def check_clocks(clocks, ports, rows, failures):
    """Every clock at the period of the specification, and a clock on each clock port"""
    if "clk" not in ports:
        failures.append("the top has no clk port")
    for port in sorted(ports):
        if port not in clocks or port not in clocks[port][1]:
            failures.append(f"no clock {port} on port {port}")
    for name, (period, sources) in sorted(clocks.items()):
        if name in SPECIFIED_PERIODS:
            specified = SPECIFIED_PERIODS[name]
            if sources != [name]:
                failures.append(f"clock {name} is on {' '.join(sources) or 'no port'}, not on port {name}")
        elif name in VIRTUAL_CLOCKS:
            specified = SPECIFIED_PERIODS[VIRTUAL_CLOCKS[name]]
            if sources:
                failures.append(f"virtual clock {name} has sources {' '.join(sources)}")
        else:
            failures.append(f"clock {name} ({period} ps) is not a clock of the specification")
            continue
        passes = abs(period - specified) < 0.001
        rows.append((f"clock {name} period (ps), specified {specified:g}", f"{period:g}", "ok" if passes else "FAIL"))
        if not passes:
            failures.append(f"clock {name} has a period of {period:g} ps, not the specified {specified:g} ps")


def read_waivers(path, unit, failures):
    """Registers of this unit whose data pins may be untimed, from the waiver list"""
    registers = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(maxsplit=2)
        if len(fields) < 3:
            failures.append(f"{path}:{number}: a waiver needs a unit, a register and a reason")
        elif fields[0] == unit:
            registers.append(fields[1])
    return registers


def check_open_ends(path, waivers, rows, failures):
    """Ports without a minimum or maximum delay and unconstrained endpoints, from check_setup"""
    if not path.exists():
        failures.append(f"{path} is missing")
        return
    findings = []
    for line in path.read_text().splitlines():
        found = re.fullmatch(r"Warning: There (?:is|are) (\d+) (.+)\.", line)
        if found:
            findings.append([int(found.group(1)), found.group(2), []])
        elif line.startswith("  ") and line.strip() and findings:
            findings[-1][2].append(line.strip())
        elif line.strip():
            failures.append(f"unparsed line in {path}: {line!r}")

    # Waived endpoints: a data pin of a listed register (its name, a cell suffix, then the pin)
    used = set()
    total = 0
    for count, what, names in findings:
        listed = count
        if "unconstrained endpoint" in what and len(names) == count:
            kept = []
            for name in names:
                register = next((item for item in waivers if name.startswith(item + "$") or
                                 name.startswith(item + "/")), None)
                if register is None:
                    kept.append(name)
                else:
                    used.add(register)
                    rows.append((f"waived untimed endpoint {name}", "", "info"))
            names[:] = kept
            count = len(kept)
        total += count
        if count:
            shown = " ".join(names[:8]) + (f" and {len(names) - 8} more" if len(names) > 8 else "")
            if count < listed:
                failures.append(f"{what} ({listed - count} of {listed} waived): {shown}")
            else:
                failures.append(f"{count} {what}: {shown}")
    for register in waivers:
        if register not in used:
            failures.append(f"the waiver of {register} matches no untimed endpoint")
    rows.append(("ports without min and max delays, untimed endpoints", total, "ok" if total == 0 else "FAIL"))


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

    # Clocks and port delays of the final timing, written by the same hook
    constraints = read_constraints(reports / "constraints.rpt", failures)
    if constraints is not None:
        check_clocks(*constraints, rows, failures)
    waivers = read_waivers(Path(__file__).with_name("untimed_waivers.txt"), sys.argv[2], failures)
    check_open_ends(reports / "check_setup.rpt", waivers, rows, failures)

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

    unit = sys.argv[2]
    lines = [f"{verdict:5} {name:55} {value}" for name, value, verdict in rows]
    lines += [f"FAIL: {unit}: {failure}" for failure in failures]
    lines.append(f"{unit}: layout checks passed" if not failures else f"{unit}: layout checks failed")
    (work / "layout_check.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
