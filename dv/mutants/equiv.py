#!/usr/bin/env python3
"""Proves a planted fault of dv/mutants/table.tsv equivalent to the product with eqy.

The fault is planted in a copy of rtl/ under build/equiv/<id>/, and eqy compares the module that
holds the faulty line in both trees, read at the product size. Only eqy's PASS counts: a failed,
unfinished or timed-out run leaves the fault a survivor.
"""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

import mutants

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
FILELIST = ROOT / "rtl" / "bk_top.f"


def rows():
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    return {row["id"]: row for row in csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE)}


def sources(tree):
    names = []
    for line in FILELIST.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line:
            names.append(tree / line)
    return names


def module_of(path):
    match = re.search(r"^module\s+(\w+)", path.read_text(), re.M)
    if not match:
        raise SystemExit(f"{path} holds no module")
    return match.group(1)


def prove(row, timeout):
    folder = ROOT / "build" / "equiv" / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    gate_tree = folder / "gate"
    shutil.copytree(ROOT / "rtl", gate_tree / "rtl")

    # Plant the fault where make mutants plants it
    problem, where = mutants.plant(row, gate_tree / "rtl")
    if problem:
        print(f"{row['id']}: {row['file']} {problem}")
        return False

    top = module_of(ROOT / where.split(":", 1)[0])
    gold = " ".join(str(path) for path in sources(ROOT))
    gate = " ".join(str(path) for path in sources(gate_tree))
    config = folder / "fault.eqy"
    config.write_text(
        f"[gold]\nread_slang {gold} --top {top}\nprep -top {top}\n\n"
        f"[gate]\nread_slang {gate} --top {top}\nprep -top {top}\n\n"
        "[strategy sat]\nuse sat\ndepth 5\n"
    )
    try:
        result = subprocess.run(["eqy", "-j", "8", "-f", config.name], cwd=folder, timeout=timeout,
                                capture_output=True, text=True)
    except subprocess.TimeoutExpired:
        print(f"{row['id']}: eqy did not finish in {timeout} s")
        return False
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and "DONE (PASS" in result.stdout
    print(f"{row['id']}: {'equivalent' if passed else 'not proved equivalent'} ({top})")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--timeout", type=int, default=1200)
    arguments = parser.parse_args()
    table = rows()
    missing = [name for name in arguments.ids if name not in table]
    if missing:
        raise SystemExit(f"no rows {', '.join(missing)}")
    results = [prove(table[name], arguments.timeout) for name in arguments.ids]
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
