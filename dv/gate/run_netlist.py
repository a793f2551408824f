#!/usr/bin/env python3
"""Runs one cocotb test of a bench on a gate-level netlist in Verilator, in place of the bench's RTL."""

import argparse
import sys
from dataclasses import replace
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import benchlib  # noqa: E402

# The cell models trip style and width warnings that say nothing about the design
NETLIST_BUILD_ARGS = ["-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN", "-Wno-SPECIFYIGN", "--output-split", "20000"]

_stock_runner = benchlib._verilator_runner


def _netlist_runner(timeout):
    """The stock runner without --public-flat-rw.

    Every net of a netlist public took over 6 GB and half an hour before compiling, so only the
    signals that the test touches are made public, by a control file.
    """
    runner = _stock_runner(timeout)
    stock_build_command = runner._build_command

    def build_command():
        commands = stock_build_command()
        commands[0] = [word for word in commands[0] if word != "--public-flat-rw"]
        return commands

    runner._build_command = build_command
    return runner


def control_file(path, public):
    lines = ["`verilator_config"]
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
                        help="file list of the packages, cell models, macro models and netlist")
    parser.add_argument("--bench", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--public", action="append", default=[], required=True,
                        help="MODULE:PATTERN[,PATTERN...] of the signals that the test reads or drives")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of the run in seconds")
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
    control_file(control, arguments.public)
    sources = build_dir / "sources.f"
    sources.write_text(arguments.netlist_list.read_text().rstrip("\n") + f"\n{control}\n")

    # The netlist has no parameters: its size was fixed in synthesis
    netlist_bench = replace(
        bench,
        filelist=str(sources),
        parameters={},
        build_args=[*bench.build_args, *NETLIST_BUILD_ARGS],
        timeout=arguments.timeout,
    )
    benchlib._verilator_runner = _netlist_runner
    try:
        model_dir = benchlib.build(netlist_bench, build_dir)
    except (benchlib.BuildError, benchlib.BenchError) as error:
        print(f"FAIL {bench.name}::{arguments.test} on the netlist: {error}")
        return 1
    outcome = benchlib.run_test(netlist_bench, arguments.test, build_dir, model_dir, arguments.seed)
    line = f"{outcome.status.upper()} {bench.name}::{arguments.test} on the netlist, seed {arguments.seed}"
    if not outcome.passed:
        line += f": {outcome.detail} [{outcome.log}]"
    print(line)
    return 0 if outcome.passed else 1


if __name__ == "__main__":
    sys.exit(main())
