"""Builds the bench models and runs the tests several at a time, longest first."""

import heapq
import multiprocessing
import os
import sys
import threading
from concurrent.futures import Future, ProcessPoolExecutor, ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import benchlib  # noqa: E402

_schedule = None


def run_settings():
    return {
        "bench": os.environ.get("BENCH", ""),
        "testcase": os.environ.get("TESTCASE", ""),
        "seed": int(os.environ.get("SEED", "") or 1),
        "coverage": os.environ.get("COVERAGE", "0") == "1",
        "waves": os.environ.get("WAVES", "0") == "1",
        "long": os.environ.get("LONG", "0") == "1",
        "jobs": max(1, int(os.environ.get("JOBS", "") or os.cpu_count() or 1)),
    }


def _build(bench, settings):
    build_dir = benchlib.build_dir_for(bench, coverage=settings["coverage"])
    return benchlib.build(bench, build_dir, coverage=settings["coverage"], waves=settings["waves"])


def _failure(future):
    if future.cancelled():
        return RuntimeError("cancelled before it finished")
    return future.exception()


class Schedule:
    """Runs every chosen test as soon as its model is built, in at most JOBS simulator processes.

    Tests wait in one queue ordered by their expected time (dv/test_times.tsv), so the longest
    start first and no test waits behind another while a process is free. Runs go to processes,
    not threads, because a run sets the search path and environment that its simulator inherits.
    """

    def __init__(self, chosen, settings):
        self.settings = settings
        self.results = {(bench.name, test): Future() for bench, test in chosen}
        self.ready = []
        self.waiting = len(chosen)
        self.free = settings["jobs"]
        self.lock = threading.Condition()
        times = benchlib.expected_times()
        self.priority = {(bench.name, test): benchlib.expected_time(times, bench, test) for bench, test in chosen}

        benches = sorted({bench.name: bench for bench, _ in chosen}.values(), key=benchlib.build_weight, reverse=True)
        self.tests = {}
        for bench, test in chosen:
            self.tests.setdefault(bench.name, []).append(test)

        # One build for each model, which every bench that shares it waits for
        models = {}
        for bench in benches:
            try:
                sources, build_args = benchlib.build_settings(bench, coverage=settings["coverage"])
                key = benchlib.model_key(bench, sources, build_args, settings["waves"])
            except benchlib.BenchError:
                key = bench.name
            models.setdefault(key, []).append(bench)
        # Spawned rather than forked, because build threads are running when the first run starts
        self.runs = ProcessPoolExecutor(max_workers=settings["jobs"], mp_context=multiprocessing.get_context("spawn"))
        build_jobs = int(os.environ.get("BUILD_JOBS", "") or max(2, settings["jobs"] // 2))
        self.builds = ThreadPoolExecutor(max_workers=max(1, min(len(models), build_jobs)))
        for sharing in models.values():
            build = self.builds.submit(_build, sharing[0], settings)
            build.add_done_callback(lambda done, sharing=sharing: self._built(sharing, done))
        self.dispatcher = threading.Thread(target=self._dispatch, daemon=True)
        self.dispatcher.start()

    def _built(self, sharing, build):
        error = _failure(build)
        with self.lock:
            for bench in sharing:
                for test in self.tests[bench.name]:
                    if error is not None:
                        self.results[(bench.name, test)].set_exception(error)
                        self.waiting -= 1
                    else:
                        heapq.heappush(self.ready, (-self.priority[(bench.name, test)], bench.name, test, bench,
                                                    build.result()))
            self.lock.notify_all()

    def _dispatch(self):
        while True:
            with self.lock:
                while self.waiting and not (self.ready and self.free):
                    self.lock.wait()
                if not self.waiting:
                    return
                _, name, test, bench, model_dir = heapq.heappop(self.ready)
                self.free -= 1
                self.waiting -= 1
            build_dir = benchlib.build_dir_for(bench, coverage=self.settings["coverage"])
            try:
                run = self.runs.submit(benchlib.run_test, bench, test, build_dir, model_dir, self.settings["seed"],
                                       waves=self.settings["waves"])
            except RuntimeError as error:
                # The pool is shut down or broken, so no later run can start either
                self.results[(name, test)].set_exception(error)
                self._finished(None)
                continue
            run.add_done_callback(lambda done, key=(name, test): self._deliver(key, done))

    def _deliver(self, key, run):
        error = _failure(run)
        if error is None:
            self.results[key].set_result(run.result())
        else:
            self.results[key].set_exception(error)
        self._finished(run)

    def _finished(self, run):
        with self.lock:
            self.free += 1
            self.lock.notify_all()

    def result(self, bench, test):
        return self.results[(bench.name, test)].result()

    def close(self):
        self.builds.shutdown(wait=True, cancel_futures=True)
        with self.lock:
            # Tests that never started are failed, so the dispatcher has nothing left to wait for
            for entry in self.ready:
                self.results[(entry[1], entry[2])].set_exception(RuntimeError("the session ended before the test started"))
            self.ready.clear()
            self.waiting = 0
            self.lock.notify_all()
        self.runs.shutdown(wait=True, cancel_futures=True)


def schedule():
    return _schedule


def pytest_collection_finish(session):
    global _schedule
    settings = run_settings()
    chosen = [(item.callspec.params["bench"], item.callspec.params["test"]) for item in session.items]
    if chosen and not session.config.option.collectonly:
        _schedule = Schedule(chosen, settings)


def pytest_unconfigure(config):
    if _schedule is not None:
        _schedule.close()


def pytest_collection_modifyitems(items):
    # Report in the order the runs start, so the first results come in early
    times = benchlib.expected_times()
    items.sort(key=lambda item: -benchlib.expected_time(times, item.callspec.params["bench"],
                                                        item.callspec.params["test"]))
