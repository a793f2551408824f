"""One pytest case per cocotb test of every bench under dv/benches."""

import pytest

import benchlib
from conftest import run_settings, schedule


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
    try:
        outcome = schedule().result(bench, test)
    except (benchlib.BuildError, benchlib.BenchError) as error:
        pytest.fail(str(error), pytrace=False)
    if not outcome.passed:
        pytest.fail(
            f"{bench.name}::{test} {outcome.status} with seed {run_settings()['seed']}: {outcome.detail}\n"
            f"log: {outcome.log}\n{benchlib.tail(outcome.log, 30)}",
            pytrace=False,
        )
