#!/usr/bin/env python3
"""Fails unless the units named include every unit of bk_top.

Usage: pnr_units.py UNIT...
"""

import re
import sys
from pathlib import Path


def main():
    repo = Path(__file__).resolve().parent.parent
    laid_out = set(sys.argv[1:])
    failures = []

    # Modules that bk_top instantiates
    top_text = (repo / "rtl" / "bk_top.sv").read_text()
    instances = set(re.findall(r"^\s*(bk_\w+)\s*(?:#\s*\(|\w+\s*\()", top_text, re.MULTILINE))
    if not instances:
        failures.append("found no instance in rtl/bk_top.sv")

    # bk_top itself is wiring between its instances, so it must hold no register of its own
    if re.search(r"^\s*always_(ff|latch)\b", top_text, re.MULTILINE):
        failures.append("rtl/bk_top.sv holds registers of its own, which no layout run covers")

    # Units that synthesis keeps with their own ports, which adds bk_code inside bk_corr
    synth_text = (repo / "tools" / "synth.sh").read_text()
    found = re.search(r'if \[ "\$top" = bk_top \]; then\s+units="([^"]+)"', synth_text)
    if not found:
        failures.append("found no unit list for bk_top in tools/synth.sh")
    kept = set(found.group(1).split()) if found else set()

    units = instances | kept
    for unit in sorted(units):
        print(f"{unit:14} {'in this run' if unit in laid_out else 'MISSING'}")
        if unit not in laid_out:
            failures.append(f"{unit} is not laid out in this run")

    for failure in failures:
        print(f"FAIL: {failure}")
    print("every unit of bk_top is laid out" if not failures else "units of bk_top are missing from the run")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
