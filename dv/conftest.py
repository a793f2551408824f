"""Starts the bench builds, largest first, and orders the tests to match."""

import os
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import benchlib  # noqa: E402

_builds = None


def run_settings():
    return {
        "bench": os.environ.get("BENCH", ""),
        "testcase": os.environ.get("TESTCASE", ""),
        "seed": int(os.environ.get("SEED", "") or 1),
        "coverage": os.environ.get("COVERAGE", "0") == "1",
        "waves": os.environ.get("WAVES", "0") == "1",
        "long": os.environ.get("LONG", "0") == "1",
    }


def _build_quietly(bench, settings):
    try:
        benchlib.build(
            bench,
            benchlib.build_dir_for(bench, coverage=settings["coverage"]),
            coverage=settings["coverage"],
            waves=settings["waves"],
        )
    except (benchlib.BuildError, benchlib.BenchError):
        # Reported by each of the bench's tests
        pass


def pytest_configure(config):
    global _builds
    if hasattr(config, "workerinput"):
        return
    settings = run_settings()
    try:
        chosen = benchlib.select(benchlib.load_benches(), settings["bench"], settings["testcase"],
                                 long=settings["long"])
    except benchlib.BenchError:
        return
    benches = sorted({bench.name: bench for bench, _ in chosen}.values(), key=benchlib.build_weight, reverse=True)
    workers = max(1, min(len(benches), int(os.environ.get("BUILD_JOBS", "") or max(2, (os.cpu_count() or 2) // 2))))

    # With xdist the controlling process runs no tests, so its builds can go on while the workers start.
    # Alone, it builds first, because a test run changes the environment that a build reads.
    pool = ThreadPoolExecutor(max_workers=workers)
    _builds = [pool.submit(_build_quietly, bench, settings) for bench in benches]
    pool.shutdown(wait=config.getoption("numprocesses", None) in (None, 0))


def pytest_unconfigure(config):
    for build in _builds or []:
        build.result()


def pytest_collection_modifyitems(items):
    # Largest benches first: their builds start first and their tests tend to run longest. Among
    # benches of one size, the one with the longest wall-clock limit goes first.
    weights = {}
    for item in items:
        bench = item.callspec.params["bench"]
        if bench.name not in weights:
            weights[bench.name] = benchlib.build_weight(bench)
    items.sort(key=lambda item: (-weights[item.callspec.params["bench"].name],
                                 -item.callspec.params["bench"].timeout,
                                 item.callspec.params["bench"].name))
