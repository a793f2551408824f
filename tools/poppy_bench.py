#!/usr/bin/env python3
"""Runs the cocotb benches on Poppy, which simulates in four states, and judges them by their results files.

Poppy exits 0 even when a cocotb test fails, so every verdict comes from results.xml. It also reports a
failed concurrent assertion only as an error line in its log, so a log with such a line fails the test,
unless the test names that assertion in EXPECTED_ASSERTIONS.
The selection follows BENCH and TESTCASE as make test does; Verilator's own build options of a bench
are not used. With GATE_NETLIST_LIST set to a file list (packages, cell models, macro models and a
netlist of the bench's top), the design's RTL is replaced by that list, the top's parameters are
dropped because the netlist has none, and timing checks are off.
"""

import argparse
import ast
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))

import benchlib  # noqa: E402

POPPY = os.environ.get("POPPY", "poppy")
ASSERTION_FAILED = "[ProcAssertFail]"


def gpi_environment():
    import cocotb_tools.config
    import find_libpython

    libpython = find_libpython.find_libpython()
    if libpython is None:
        raise SystemExit("libpython was not found, so cocotb cannot start inside the simulator")
    return {
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": f"{libpython};{cocotb_tools.config.pygpi_entry_point()}",
        "TOPLEVEL_LANG": "verilog",
    }, str(cocotb_tools.config.lib_name_path("vpi", "icarus"))


def expected_assertions(bench, test):
    """Scope endings of the assertions that a test fires on purpose, from EXPECTED_ASSERTIONS in its module."""
    tree = ast.parse((bench.folder / f"{bench.test_module}.py").read_text())
    for node in tree.body:
        if isinstance(node, ast.Assign) and any(
            isinstance(target, ast.Name) and target.id == "EXPECTED_ASSERTIONS" for target in node.targets
        ):
            return list(ast.literal_eval(node.value).get(test, []))
    return []


def failed_assertions(log):
    """(line, scope) of every failed assertion; Poppy gives the scope on the line after the message."""
    lines = log.read_text(errors="replace").splitlines()
    failures = []
    for index, line in enumerate(lines):
        if ASSERTION_FAILED in line:
            following = lines[index + 1] if index + 1 < len(lines) else ""
            scope = following.split("Scope:", 1)[1].strip() if "Scope:" in following else ""
            failures.append((line.strip(), scope))
    return failures


def run(bench, test, seed, work, vpi_library, base_env):
    run_dir = work / bench.name / test
    shutil.rmtree(run_dir, ignore_errors=True)
    run_dir.mkdir(parents=True)
    netlist_list = os.environ.get("GATE_NETLIST_LIST")
    if netlist_list:
        sources = [Path(line) for line in Path(netlist_list).read_text().split()]
        sources += [bench.folder / extra for extra in bench.extra_sources]
    else:
        sources = benchlib.bench_sources(bench)
    (run_dir / "sources.f").write_text("".join(f"{source}\n" for source in sources))

    command = [POPPY, "sim", "-f", str(run_dir / "sources.f"), "--top", bench.toplevel]
    if netlist_list:
        command += ["-nospecify"]
    else:
        command += [f"-G{name}={value}" for name, value in bench.parameters.items()]
    command += [f"-D{name}={value}" for name, value in bench.defines.items()]
    command += ["--timescale", "/".join(bench.timescale), "-vpi", vpi_library, "--seed", str(seed)]

    python_path = [str(bench.folder)]
    python_path += [str((bench.folder / folder).resolve()) for folder in bench.python_paths]
    python_path += [str(ROOT / "dv"), os.environ.get("PYTHONPATH", "")]
    env = dict(os.environ)
    env.update(base_env)
    env.update(
        {
            "COCOTB_TEST_MODULES": bench.test_module,
            "COCOTB_TOPLEVEL": bench.toplevel,
            "COCOTB_TEST_FILTER": rf"^(.*\.)?{test}(/.*)?$",
            "COCOTB_RANDOM_SEED": str(seed),
            "COCOTB_RESULTS_FILE": str(run_dir / "results.xml"),
            "PYTHONPATH": os.pathsep.join(part for part in python_path if part),
        }
    )

    # A netlist runs far slower than the RTL, so it gets its own wall-clock limit
    timeout = int(os.environ.get("GATE_TIMEOUT", bench.timeout)) if netlist_list else bench.timeout
    log = run_dir / "sim.log"
    with open(log, "w") as handle:
        try:
            subprocess.run(
                command, cwd=run_dir, env=env, stdout=handle, stderr=subprocess.STDOUT,
                timeout=timeout, check=False,
            )
        except subprocess.TimeoutExpired:
            return benchlib.Outcome(bench.name, test, "timeout", f"over {timeout} s", log), False
    status, detail = benchlib.read_results(run_dir / "results.xml", test)
    expected = expected_assertions(bench, test)
    failures = failed_assertions(log)
    unexpected = [(line, scope) for line, scope in failures if not any(scope.endswith(end) for end in expected)]
    missing = [end for end in expected if not any(scope.endswith(end) for _, scope in failures)]
    if unexpected and status == "passed":
        status = "failed"
        detail = f"{len(unexpected)} assertion failures, first: {unexpected[0][0]} in {unexpected[0][1] or 'no scope'}"
    elif missing and status == "passed":
        status = "failed"
        detail = f"expected assertion did not fail: {', '.join(missing)}"
    return benchlib.Outcome(bench.name, test, status, detail, log), bool(expected)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "4state")
    arguments = parser.parse_args()

    if shutil.which(POPPY) is None:
        raise SystemExit(f"{POPPY} is not on PATH")
    seed = int(os.environ.get("SEED") or 1)
    chosen = benchlib.select(
        benchlib.load_benches(), os.environ.get("BENCH", ""), os.environ.get("TESTCASE", "")
    )
    if not chosen:
        raise SystemExit("no test was selected")
    issues = benchlib.known_issues()
    base_env, vpi_library = gpi_environment()
    work = arguments.work.resolve()

    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        outcomes = list(
            pool.map(lambda pair: run(pair[0], pair[1], seed, work, vpi_library, base_env), chosen)
        )

    failures = 0
    for outcome, expects_assertions in outcomes:
        # A test that fires assertions on purpose is judged here alone, since the known issues list the
        # two-state runs, where such a test cannot hold a signal unknown
        reason = None if expects_assertions else issues.get((outcome.bench, outcome.test))
        label = outcome.status.upper()
        if reason is not None:
            label += " (known issue)"
        elif not outcome.passed:
            failures += 1
        line = f"{label:22} {outcome.bench}::{outcome.test}"
        if not outcome.passed:
            line += f"  {outcome.detail}  [{outcome.log}]"
        print(line)
    print(f"{len(outcomes) - failures} of {len(outcomes)} passed or are known issues, seed {seed}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
