#!/usr/bin/env python3
"""Runs one cocotb test of a bench on a gate-level netlist in Verilator, in place of the bench's RTL."""

import argparse
import resource
import sys
import time
from dataclasses import replace
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import benchlib  # noqa: E402

# Warnings from the netlist's generated names say nothing about the design
NETLIST_BUILD_ARGS = ["-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN", "--output-split", "20000"]

# Optimization of the model's C++
COMPILE_OPTIONS = ["OPT_FAST=-O1", "OPT_SLOW=-O1"]

_stock_runner = benchlib._verilator_runner


def _netlist_runner(timeout, jobs):
    """The stock runner without --public-flat-rw, with a job limit and a time limit on the build.

    Every net of a netlist public took over 6 GB and half an hour before compiling, so only the
    signals that the test touches are made public, by a control file.
    """
    runner = _stock_runner(timeout)
    stock_build_command = runner._build_command

    def build_command():
        verilate, compile_model = stock_build_command()
        verilate = [word for word in verilate if word != "--public-flat-rw"]
        # Hierarchical blocks are verilated one at a time, to bound memory
        verilate[1:1] = ["--verilate-jobs", str(jobs), "--build-jobs", "1"]
        compile_model = [compile_model[0], "-j", str(jobs), *compile_model[3:], *COMPILE_OPTIONS]
        limit = ["timeout", "--kill-after=10", str(timeout)]
        return [limit + verilate, limit + compile_model]

    runner._build_command = build_command
    return runner


def peak_memory():
    """Largest resident size of any finished child so far, in GB."""
    return resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 2**20


def control_file(path, public, hier_blocks):
    lines = ["`verilator_config"]
    for module in hier_blocks:
        lines.append(f'hier_block -module "{module}"')
    for entry in public:
        module, _, patterns = entry.partition(":")
        if not module or not patterns:
            raise SystemExit(f"--public wants MODULE:PATTERN[,PATTERN...], got {entry!r}")
        for pattern in patterns.split(","):
            lines.append(f'public_flat_rw -module "{module}" -var "{pattern}"')
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist-list", type=Path, required=True,
                        help="file list of the packages, macro models and netlist")
    parser.add_argument("--bench", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--public", action="append", default=[], required=True,
                        help="MODULE:PATTERN[,PATTERN...] of the signals that the test reads or drives")
    parser.add_argument("--hier-block", action="append", default=[],
                        help="module verilated once, on its own, for all its instances")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600,
                        help="wall-clock limit of the build and of the run, each, in seconds")
    parser.add_argument("--jobs", type=int, default=2, help="threads of the build")
    parser.add_argument("--work", type=Path, required=True)
    arguments = parser.parse_args()

    benches = benchlib.load_benches()
    if arguments.bench not in benches:
        raise SystemExit(f"no bench {arguments.bench}")
    bench = benches[arguments.bench]
    if arguments.test not in bench.tests():
        raise SystemExit(f"bench {bench.name} has no test {arguments.test}")

    build_dir = arguments.work.resolve() / bench.name
    build_dir.mkdir(parents=True, exist_ok=True)
    control = build_dir / "public.vlt"
    control_file(control, arguments.public, arguments.hier_block)
    sources = build_dir / "sources.f"
    sources.write_text(arguments.netlist_list.read_text().rstrip("\n") + f"\n{control}\n")

    # The netlist has no parameters: its size was fixed in synthesis
    hierarchical = ["--hierarchical"] if arguments.hier_block else []
    netlist_bench = replace(
        bench,
        filelist=str(sources),
        parameters={},
        build_args=[*bench.build_args, *NETLIST_BUILD_ARGS, *hierarchical],
        timeout=arguments.timeout,
    )
    benchlib._verilator_runner = lambda timeout: _netlist_runner(timeout, arguments.jobs)
    started = time.monotonic()
    try:
        model_dir = benchlib.build(netlist_bench, build_dir)
    except (benchlib.BuildError, benchlib.BenchError) as error:
        print(f"FAIL {bench.name}::{arguments.test} on the netlist: {error}")
        return 1
    finally:
        print(f"netlist model build: {time.monotonic() - started:.0f} s, {peak_memory():.1f} GB peak")
    started = time.monotonic()
    outcome = benchlib.run_test(netlist_bench, arguments.test, build_dir, model_dir, arguments.seed)
    print(f"netlist test run: {time.monotonic() - started:.0f} s, {peak_memory():.1f} GB peak")
    line = f"{outcome.status.upper()} {bench.name}::{arguments.test} on the netlist, seed {arguments.seed}"
    if not outcome.passed:
        line += f": {outcome.detail} [{outcome.log}]"
    print(line)
    return 0 if outcome.passed else 1


if __name__ == "__main__":
    sys.exit(main())
