#!/usr/bin/env python3
"""Cells, registers, area and macros of each unit, from gatesyn's cell usage report in a synthesis log.

Usage: unit_report.py SYNTH_LOG OUT_FILE
"""

import re
import sys
from pathlib import Path

SECTION = re.compile(r"^=== (.+) ===$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+([0-9.]+)\s+(\S+)$")
TOTAL_LINE = re.compile(r"^\s+(\d+)\s+([0-9.]+) cells$")
REGISTER = re.compile(r"^(ASYNC_DFF|DFF|DHL|DLL|SDF)")
MACRO = re.compile(r"^fake")


def read_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        found = SECTION.match(line)
        if found:
            name = found.group(1)
            sections[name] = {"cells": {}, "total": None}
            continue
        if name is None:
            continue
        found = TOTAL_LINE.match(line)
        if found:
            sections[name]["total"] = (int(found.group(1)), float(found.group(2)))
            continue
        found = CELL_LINE.match(line)
        if found:
            sections[name]["cells"][found.group(3)] = (int(found.group(1)), float(found.group(2)))
        elif line.startswith("Chip area for module"):
            name = None
    return sections


def main():
    log, out = Path(sys.argv[1]), Path(sys.argv[2])
    sections = read_sections(log.read_text())
    if "bk_top" not in sections or sections["bk_top"]["total"] is None:
        print(f"FAIL: no cell usage report of bk_top in {log}", file=sys.stderr)
        return 1

    # Each kept unit has a section of its own cells; bk_code sits inside bk_corr, and the section of
    # bk_top is flattened with bk_glue, its reset release and parity total
    units = [name for name in sections if name not in ("bk_top", "design hierarchy")]
    rows = []
    for name in units + ["bk_top"]:
        leaf = sections[name]["cells"]
        count = sum(value[0] for cell, value in leaf.items() if not MACRO.match(cell))
        area = sum(value[1] for value in leaf.values())
        registers = sum(value[0] for cell, value in leaf.items() if REGISTER.match(cell))
        macros = {cell: value[0] for cell, value in leaf.items() if MACRO.match(cell)}
        label = "bk_top (bk_glue)" if name == "bk_top" else name
        rows.append((label, count, registers, area, macros))

    total = (sum(row[1] for row in rows), sum(row[2] for row in rows), sum(row[3] for row in rows))
    lines = [f"{'unit':16} {'cells':>9} {'registers':>10} {'area um2':>11}  macros"]
    for label, count, registers, area, macros in rows:
        macro_text = ", ".join(f"{number} {cell}" for cell, number in sorted(macros.items())) or "-"
        lines.append(f"{label:16} {count:9d} {registers:10d} {area:11.1f}  {macro_text}")
    lines.append(f"{'total':16} {total[0]:9d} {total[1]:10d} {total[2]:11.1f}")
    out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
