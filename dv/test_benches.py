"""One pytest case per cocotb test of every bench under dv/benches."""

import pytest

import benchlib
from conftest import run_settings


def pytest_generate_tests(metafunc):
    settings = run_settings()
    chosen = benchlib.select(benchlib.load_benches(), settings["bench"], settings["testcase"],
                            long=settings["long"])
    issues = benchlib.known_issues()
    cases = []
    for bench, test in chosen:
        marks = []
        reason = issues.get((bench.name, test))
        if reason is not None:
            marks.append(pytest.mark.xfail(reason=f"known issue: {reason}", strict=False))
        cases.append(pytest.param(bench, test, id=f"{bench.name}::{test}", marks=marks))
    metafunc.parametrize(("bench", "test"), cases)


def test_cocotb(bench, test):
    settings = run_settings()
    build_dir = benchlib.build_dir_for(bench, coverage=settings["coverage"])
    try:
        model_dir = benchlib.build(bench, build_dir, coverage=settings["coverage"], waves=settings["waves"])
    except (benchlib.BuildError, benchlib.BenchError) as error:
        pytest.fail(str(error), pytrace=False)

    outcome = benchlib.run_test(bench, test, build_dir, model_dir, settings["seed"], waves=settings["waves"])
    if not outcome.passed:
        pytest.fail(
            f"{bench.name}::{test} {outcome.status} with seed {settings['seed']}: {outcome.detail}\n"
            f"log: {outcome.log}\n{benchlib.tail(outcome.log, 30)}",
            pytrace=False,
        )
