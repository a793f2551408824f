#!/usr/bin/env python3
"""Draws one-line RTL faults into dv/mutants/table.tsv and runs each against the test named for it.

draw picks lines of one unit with shuf, half in control logic and half in datapath, and gives each
the first fault of a fixed operator list that the line allows, in an order that is shuffled from
the same seed. It only appends rows. run plants each row's fault in a copy of rtl/ under
build/mutants/slots/<bench>/, where the rows of one bench run one after another, and keeps the
planted file and the run under build/mutants/<id>/. Only a failing test, which includes an
assertion or the bench's cycle watchdog, kills a fault. A build error, a wall-clock time-out or a
simulator that leaves no verdict does not. A row whose line has moved is planted on the nearest line
with its old text within 40 lines of the recorded one, or else on the only line of the unit's files
that holds that text, which is where a split of the unit puts it. With no such line, or with more
than one, the row's line is gone. A row is not run when its bench or test is missing, when its test
does not pass on the product, or when its line is gone. Such a row fails the run as a survivor does,
because a row leaves the table only by a change to the table.
"""

import argparse
import hashlib
import random
import re
import shutil
import subprocess
import sys
import functools
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import benchlib  # noqa: E402

DEFAULT_TABLE = ROOT / "dv" / "mutants" / "table.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
MAX_WAIVED = 2
TABLE = DEFAULT_TABLE
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "bench", "test"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that make mutants plants in a copy of rtl/",
    "# under build/mutants/<id>/, never in the product, and runs against the named test.",
    "# Rows are only appended (make mutants-draw), and leave only if they do not build or their line is gone.",
    "\t".join(COLUMNS),
]

CONTROL_NAMES = re.compile(
    r"(state|valid|ready|busy|pending|full|empty|enable|_en\b|\ben\b|start|done|req|ack|grant|primed|"
    r"flag|error|stall|hold|push|pop|take|accept|commit|apply|seq)",
    re.IGNORECASE,
)
SKIP_START = re.compile(
    r"^(//|/\*|\*|module\b|endmodule|import\b|logic\b|wire\b|reg\b|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|typedef\b|function\b|endfunction|task\b|endtask|end\b|begin\b|endcase|endgenerate|"
    r"generate\b|default\s*:\s*$|\)|\.|`|for\s*\(\s*genvar|genvar\b|bk_\w+\s*(#|\w+\s*\()|always_ff\b|"
    r"always_comb\b|always_latch\b|initial\b|case\b|unique\b|priority\b|else\s*$|else\s+begin\s*$|"
    r"\$|assert\b|property\b|endproperty|a_\w+\s*:)"
)


# Fault operators, in their fixed order
def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return f"{text[:start]}!({text[start:index]}){text[index:]}"
    return None


def swap_equality(text):
    match = re.search(r"==|!=", text)
    if not match:
        return None
    swapped = "!=" if match.group() == "==" else "=="
    return text[: match.start()] + swapped + text[match.end() :]


def relational_boundary(text):
    body_start = _expression_start(text)
    pattern = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])")
    for match in pattern.finditer(text, body_start):
        swapped = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[match.group()]
        return text[: match.start()] + swapped + text[match.end() :]
    return None


def swap_logic(text):
    match = re.search(r"&&|\|\|", text)
    if not match:
        return None
    swapped = "||" if match.group() == "&&" else "&&"
    return text[: match.start()] + swapped + text[match.end() :]


def constant_off_by_one(text):
    body_start = _expression_start(text)
    pattern = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w'.\[:])(\d+)(?![\w'.\]:])")
    for match in pattern.finditer(text, body_start):
        if match.group(1):
            width, radix, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
            base = {"d": 10, "h": 16, "b": 2}[radix]
            value = (int(digits, base) + 1) % (1 << int(width))
            formatted = {"d": str(value), "h": f"{value:x}", "b": f"{value:b}"}[radix]
            replacement = f"{width}'{radix}{formatted}"
        else:
            replacement = str(int(match.group(4)) + 1)
        return text[: match.start()] + replacement + text[match.end() :]
    return None


def stuck_at_reset(text):
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-]+\s*(?:<=|=)\s*)(.+?)(\s*;.*)$", text)
    if not match or match.group(2).strip() in ("'0", "0", "1'b0"):
        return None
    return f"{match.group(1)}'0{match.group(3)}"


def drop_term(text):
    body_start = _expression_start(text)
    pattern = re.compile(r"\s*(?<![&|+\-])([+\-^]|\|(?!\|)|&(?!&))\s*([A-Za-z_][\w.]*(\[[^\]]*\])?)(?=\s*[;)])")
    matches = list(pattern.finditer(text, body_start))
    if not matches:
        return None
    match = matches[-1]
    return text[: match.start()] + text[match.end() :]


def swap_arith(text):
    body_start = _expression_start(text)
    match = re.compile(r"(?<=[\w)\]])\s*([+\-])\s*(?=[\w(])").search(text, body_start)
    if not match:
        return None
    swapped = "-" if match.group(1) == "+" else "+"
    return text[: match.start(1)] + swapped + text[match.end(1) :]


def swap_bitwise(text):
    body_start = _expression_start(text)
    match = re.compile(r"(?<![&|])(&|\|)(?![&|=])").search(text, body_start)
    if not match:
        return None
    swapped = "|" if match.group() == "&" else "&"
    return text[: match.start()] + swapped + text[match.end() :]


OPERATORS = {
    "control": [invert_condition, swap_equality, relational_boundary, swap_logic, stuck_at_reset],
    "datapath": [constant_off_by_one, drop_term, swap_arith, swap_bitwise, stuck_at_reset],
}


def _expression_start(text):
    """Index after the assignment operator, so that a nonblocking <= is never taken for a compare."""
    match = re.match(r"^\s*(?:assign\s+)?[\w.\[\]:+\-]+\s*(<=|=)(?!=)", text)
    return match.end() if match else 0


# Tables
def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE}: a row has {len(fields)} fields, not {len(COLUMNS)}: {line!r}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def append_rows(rows):
    if not TABLE.exists():
        TABLE.write_text("\n".join(HEADER) + "\n")
    with open(TABLE, "a") as handle:
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


# Drawing
def unit_files(unit):
    files = sorted({*ROOT.glob(f"rtl/{unit}.sv"), *ROOT.glob(f"rtl/{unit}_*.sv")})
    if not files:
        raise SystemExit(f"no RTL files for unit {unit} (rtl/{unit}.sv or rtl/{unit}_*.sv)")
    return files


def candidate_lines(path):
    """(line number, text, kind) of each line that a fault operator can change."""
    candidates = []
    simulation_only = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//", 1)[0].strip()
        words = code.split()
        directive = words[0] if words else ""
        on_synthesis = words[1:2] == ["SYNTHESIS"]
        if directive in ("`ifdef", "`ifndef"):
            simulation_only.append(directive == "`ifndef" and on_synthesis)
            continue
        if directive == "`else" and simulation_only:
            simulation_only[-1] = not simulation_only[-1]
            continue
        if directive == "`endif" and simulation_only:
            simulation_only.pop()
            continue
        if any(simulation_only) or not code:
            continue
        is_condition = bool(re.match(r"^(end\s+)?(else\s+)?if\s*\(", code))
        if SKIP_START.match(code) and not is_condition:
            continue
        # Only statements and conditions; the reset test of a register is structure, not logic
        if not is_condition and _expression_start(code) == 0:
            continue
        if re.match(r"^if\s*\(\s*!\s*\w*rst_n\s*\)", code):
            continue
        # Generate conditions on parameters change nothing at the size a bench builds
        if re.search(r"begin\s*:\s*g_\w+$", code):
            continue
        control = is_condition or "?" in code
        target = re.match(r"^(?:assign\s+)?([\w.]+)", code)
        if target and CONTROL_NAMES.search(target.group(1)):
            control = True
        kind = "control" if control else "datapath"
        if any(operator(code) not in (None, code) for operator in OPERATORS[kind]):
            candidates.append((number, code, kind))
    return candidates


def seeded_bytes(seed_text, size=1 << 16):
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed_text}:{counter}".encode()).digest()
        counter += 1
    return bytes(stream)


def shuf_pick(items, count, source):
    """Picks count items with shuf, seeded by the random source file."""
    if count <= 0 or not items:
        return []
    listing = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=listing,
        capture_output=True,
        text=True,
        check=True,
    )
    return [items[int(word)] for word in result.stdout.split()]


def draw(arguments):
    if not (arguments.unit and arguments.count and arguments.bench and arguments.test):
        raise SystemExit("draw needs UNIT, COUNT, BENCH and TEST")
    count = int(arguments.count)
    benches = benchlib.load_benches()
    if arguments.bench not in benches:
        raise SystemExit(f"no bench named {arguments.bench}")
    if arguments.test not in benches[arguments.bench].tests():
        raise SystemExit(f"bench {arguments.bench} has no test named {arguments.test}")

    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    pools = {"control": [], "datapath": []}
    for path in unit_files(arguments.unit):
        relative = str(path.relative_to(ROOT))
        for number, code, kind in candidate_lines(path):
            if (relative, number) not in taken:
                pools[kind].append((relative, number, code))

    seed_text = f"{arguments.unit}:{len(rows)}"
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random_source"
    source.write_bytes(seeded_bytes(seed_text))
    wanted = {"control": (count + 1) // 2, "datapath": count // 2}
    picked = []
    for kind in ("control", "datapath"):
        chosen = shuf_pick(pools[kind], wanted[kind], source)
        if len(chosen) < wanted[kind]:
            raise SystemExit(f"{arguments.unit} has only {len(chosen)} {kind} lines left to draw")
        picked += [(kind, *entry) for entry in chosen]

    chooser = random.Random(seed_text)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for kind, relative, number, code in picked:
        operators = OPERATORS[kind][:]
        chooser.shuffle(operators)
        mutated = next(result for operator in operators if (result := operator(code)) and result != code)
        new_rows.append(
            {
                "id": f"M{next_id:03d}",
                "unit": arguments.unit,
                "file": relative,
                "line": number,
                "kind": kind,
                "old": code,
                "new": mutated,
                "bench": arguments.bench,
                "test": arguments.test,
            }
        )
        next_id += 1
    append_rows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']}: {row['old']!r} -> {row['new']!r}")


# Running
def code_of(line):
    return line.strip().split("//", 1)[0].strip()


def exact_matches(path, text):
    return [index + 1 for index, line in enumerate(path.read_text().splitlines()) if code_of(line) == text]


def unit_copies(unit, rtl_copy):
    """The unit's files in a copy of rtl/: the unit's name, alone or followed by an underscore."""
    return sorted({*rtl_copy.glob(f"{unit}.sv"), *rtl_copy.glob(f"{unit}_*.sv")})


def locate(row, rtl_copy):
    """(file, line) where the row's old text now stands, or (None, why not)."""
    target = rtl_copy / Path(row["file"]).relative_to("rtl")
    number = int(row["line"])
    if target.exists():
        lines = target.read_text().splitlines()
        if number <= len(lines) and code_of(lines[number - 1]) == row["old"]:
            return target, number
        # The line moved a little: the nearest line with the same text, within a short distance
        near = sorted((abs(match - number), match) for match in exact_matches(target, row["old"])
                      if abs(match - number) <= 40)
        if near and not (len(near) > 1 and near[0][0] == near[1][0]):
            return target, near[0][1]
        if len(near) > 1:
            return None, f"line gone: two lines hold its old text equally near {row['file']}:{number}"

    # The line left for another part of the unit, after a split: exactly one line of the unit's
    # files may hold the text, its own file included
    found = [(path, match) for path in unit_copies(row["unit"], rtl_copy)
             for match in exact_matches(path, row["old"])]
    if len(found) == 1:
        return found[0]
    return None, (f"line gone: its old text stands on no line within 40 of {row['file']}:{number}, "
                  f"and on {len(found)} lines of the {row['unit']} files")


def plant(row, rtl_copy):
    """Applies one row to a copy of rtl/; returns (None, where it was planted) or (why not, None)."""
    target, number = locate(row, rtl_copy)
    if target is None:
        return number, None
    lines = target.read_text().splitlines(keepends=True)
    original = lines[number - 1]
    indent = original[: len(original) - len(original.lstrip())]
    lines[number - 1] = f"{indent}{row['new']}\n"
    target.write_text("".join(lines))
    return None, f"rtl/{target.relative_to(rtl_copy)}:{number}"


def run_rows(rows, benches, product_verdicts, seed):
    """Runs the rows of one bench in order, since they share its build folder."""
    return [run_row(row, benches, product_verdicts, seed) for row in rows]


def run_row(row, benches, product_verdicts, seed):
    started = time.monotonic()
    cpu_before = benchlib.processor_seconds()
    row, verdict, detail = _run_row(row, benches, product_verdicts, seed)
    return row, verdict, detail, time.monotonic() - started, benchlib.processor_seconds() - cpu_before


def reasons_by_row(path):
    """Row id -> reason, one line each, from a list such as dv/mutants/equivalent.txt."""
    rows = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                rows[name] = reason.strip()
    return rows


def waived_rows():
    """Survivors waived with a reason, from dv/mutants/waived.txt; the requirements allow two."""
    rows = reasons_by_row(WAIVED)
    if len(rows) > MAX_WAIVED:
        raise SystemExit(f"{WAIVED} waives {len(rows)} faults, more than {MAX_WAIVED}")
    return rows


def equivalent_rows():
    """Rows that eqy has proved equivalent, with the reason, from dv/mutants/equivalent.txt."""
    return reasons_by_row(EQUIVALENT)


def _run_row(row, benches, product_verdicts, seed):
    # A fault listed as equivalent is proved again, never taken on trust
    if row["id"] in equivalent_rows():
        result = subprocess.run([sys.executable, str(ROOT / "dv" / "mutants" / "equiv.py"), row["id"]],
                                capture_output=True, text=True)
        if result.returncode == 0:
            return row, "equivalent", "proved by eqy"
        return row, "survived", "listed as equivalent, but eqy did not prove it"
    bench = benches.get(row["bench"])
    if bench is None:
        return row, "not run", f"no bench {row['bench']}"
    try:
        tests = bench.tests()
    except benchlib.BenchError as error:
        return row, "not run", str(error)
    if row["test"] not in tests:
        return row, "not run", f"bench {row['bench']} has no test {row['test']}"
    if not product_verdicts.get((row["bench"], row["test"])):
        return row, "not run", "its test does not pass on the product"
    # Every row of a bench is built in the same folder, one after another, so the generated files
    # that the fault does not touch are the same, paths included, and come from the compiler cache.
    # The row's planted file and run are kept in a folder of its own.
    slot = WORK / "slots" / row["bench"]
    kept = WORK / row["id"]
    shutil.rmtree(slot / "rtl", ignore_errors=True)
    shutil.rmtree(kept, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", slot / "rtl")
    problem, where = plant(row, slot / "rtl")
    if problem:
        return row, "not run", problem
    kept.mkdir(parents=True)
    planted = Path(where.rsplit(":", 1)[0])
    shutil.copy2(slot / planted, kept / planted.name)
    moved = "" if where == f"{row['file']}:{row['line']}" else f"planted at {where}; "
    try:
        model_dir = benchlib.build(bench, slot / "build", rtl_dir=slot / "rtl")
    except (benchlib.BuildError, benchlib.BenchError) as error:
        for build_log in (slot / "build" / "models").glob("*/build.log"):
            shutil.copy2(build_log, kept / "build.log")
        return row, "build error", moved + str(error).splitlines()[0]
    outcome = benchlib.run_test(bench, row["test"], slot / "build", model_dir, seed)
    shutil.copytree(outcome.log.parent, kept / "run")
    verdict = {"failed": "killed", "passed": "survived"}.get(outcome.status, outcome.status)
    return row, verdict, moved + (outcome.detail.splitlines()[0] if outcome.detail else "")


def product_passes(pair, benches, seed):
    bench_name, test = pair
    bench = benches.get(bench_name)
    if bench is None or test not in bench.tests():
        return False
    try:
        build_dir = benchlib.build_dir_for(bench)
        model_dir = benchlib.build(bench, build_dir)
        return benchlib.run_test(bench, test, build_dir, model_dir, seed).passed
    except (benchlib.BuildError, benchlib.BenchError):
        return False


def run_seed(results):
    """The seed that a cocotb results file records, or None."""
    try:
        for prop in ET.parse(results).iter("property"):
            if prop.get("name") == "random_seed":
                return int(prop.get("value"))
    except (ET.ParseError, TypeError, ValueError):
        return None
    return None


def passed_in(results_root, pair, benches, seed):
    """True where an earlier run under results_root passed the test on the product as it is now.

    The run counts only if its results file is newer than every source of the bench and of its test
    module, so a run from before an edit is never taken for the product.
    """
    bench_name, test = pair
    bench = benches.get(bench_name)
    if bench is None or test not in bench.tests():
        return False
    results = results_root / bench_name / "runs" / test / "results.xml"
    if not results.exists():
        return False
    try:
        sources = [*benchlib.bench_sources(bench), *bench.folder.rglob("*.py"), *(ROOT / "dv").glob("*.py")]
    except benchlib.BenchError:
        return False
    if results.stat().st_mtime <= max(source.stat().st_mtime for source in sources):
        return False
    return run_seed(results) == seed and benchlib.read_results(results, test)[0] == "passed"


def run(arguments):
    rows = read_table()
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    if not rows:
        raise SystemExit(f"no rows to run in {TABLE}")
    benches = benchlib.load_benches()

    # Processes, not threads: a run sets the search path and environment that the simulator inherits.
    # Each named test runs once on the product first.
    pairs = sorted({(row["bench"], row["test"]) for row in rows})
    # A test that passed in a current run of the same seed (CI's coverage run) is not run again
    product_verdicts = {}
    if arguments.product_results:
        product_verdicts = {pair: True for pair in pairs if passed_in(arguments.product_results, pair, benches, arguments.seed)}
    unchecked = [pair for pair in pairs if pair not in product_verdicts]
    for bench_name, test in sorted(product_verdicts):
        print(f"{bench_name}::{test} passed on the product in {arguments.product_results}")
    with ProcessPoolExecutor(max_workers=arguments.jobs) as pool:
        check = functools.partial(product_passes, benches=benches, seed=arguments.seed)
        product_verdicts.update(zip(unchecked, pool.map(check, unchecked)))
        groups = {}
        for row in rows:
            groups.setdefault(row["bench"], []).append(row)
        # The benches with the most rows start first
        ordered = sorted(groups.values(), key=len, reverse=True)
        task = functools.partial(run_rows, benches=benches, product_verdicts=product_verdicts, seed=arguments.seed)
        finished = {result[0]["id"]: result for group in pool.map(task, ordered) for result in group}
        results = [finished[row["id"]] for row in rows]

    report = WORK / "report.tsv"
    WORK.mkdir(parents=True, exist_ok=True)
    with open(report, "w") as handle:
        handle.write("id\tunit\tkind\tverdict\tseconds\tprocessor_seconds\tdetail\n")
        for row, verdict, detail, seconds, cpu in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{verdict}\t{seconds:.0f}\t{cpu:.0f}\t{detail}\n")
            print(f"{row['id']:5} {row['unit']:14} {row['kind']:9} {verdict:12} {seconds:4.0f} s {cpu:4.0f} s cpu  {detail}")
    counts = {}
    for _, verdict, _, _, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())) + f" (report {report})")
    # A waived survivor still shows as survived, and only it may
    waived = waived_rows()
    unkilled = [row for row, verdict, _, _, _ in results
                if verdict not in ("killed", "equivalent")
                and not (verdict == "survived" and row["id"] in waived)]
    for row, verdict, _, _, _ in results:
        if verdict == "survived" and row["id"] in waived:
            print(f"{row['id']} survived and is waived: {waived[row['id']]}")
    not_run = [(row, detail) for row, verdict, detail, _, _ in results if verdict == "not run"]
    for row, detail in not_run:
        print(f"FAIL {row['id']} ({row['bench']}::{row['test']}) was not run: {detail}")
    if not_run:
        print(f"A row not run fails the run. A row leaves {TABLE.name} only by a change to the table, and a row "
              "whose line is gone is removed in the commit that draws its replacement.")
    return 1 if unkilled else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append rows for one unit")
    draw_parser.add_argument("--unit", default="")
    draw_parser.add_argument("--count", default="")
    draw_parser.add_argument("--bench", default="")
    draw_parser.add_argument("--test", default="")
    run_parser = commands.add_parser("run", help="plant and run the rows")
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--seed", type=int, default=1)
    run_parser.add_argument("--product-results", type=Path,
                            help="folder of bench folders whose runs of the same seed count as product runs")
    parser.add_argument("--table", type=Path, default=DEFAULT_TABLE, help="the table of faults")
    arguments = parser.parse_args()
    global TABLE
    TABLE = arguments.table
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
