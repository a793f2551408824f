"""Bench discovery, builds and runs, shared by the pytest driver and the mutant runner."""

from __future__ import annotations

import ast
import contextlib
import fcntl
import hashlib
import importlib.util
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BENCHES = ROOT / "dv" / "benches"
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
TEST_TIMES = ROOT / "dv" / "test_times.tsv"

REQUIRED_KEYS = {"toplevel", "filelist", "parameters", "test_module", "defines"}
OPTIONAL_KEYS = {
    "extra_sources", "timescale", "build_args", "timeout", "plusargs", "python_paths", "long_tests", "public"
}

DEFAULT_TIMEOUT = 600
TIMEOUT_EXIT_CODES = {124, 137}

# Every bench starts from random register and memory contents, so nothing can lean on initial values
RANDOM_STATE_ARGS = ["--x-assign", "unique", "--x-initial", "unique"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
# A bench that names its public signals is a large model, so its hot C++ is compiled for speed, not
# size. The flag goes to the fast files alone, because at -O2 gcc spent over twenty minutes on one
# of the one-time initialization files, which the default leaves unoptimized.
NAMED_PUBLIC_OPT_FAST = "-O2"
COVER_POINTS = ROOT / "dv" / "cover"
# Holds assertions off until every reset stage has met a clock edge (see the file)
RESET_START = ROOT / "dv" / "bk_reset_start.sv"
HIDDEN_FROM_SIMULATOR = ("PYTEST_CURRENT_TEST", "COVERAGE")
# NumPy's BLAS threads spin on idle cores in every simulator process that imports it
SIMULATOR_THREADS = {"OPENBLAS_NUM_THREADS": "1", "OMP_NUM_THREADS": "1", "MKL_NUM_THREADS": "1"}


class BenchError(Exception):
    """A bench that is declared wrongly or names a file that is missing."""


class BuildError(Exception):
    """A bench whose model did not build."""


@dataclass
class Bench:
    name: str
    folder: Path
    toplevel: str
    filelist: str
    parameters: dict
    test_module: str
    defines: dict
    extra_sources: list = field(default_factory=list)
    timescale: tuple = ("1ns", "1ps")
    build_args: list = field(default_factory=list)
    timeout: int = DEFAULT_TIMEOUT
    plusargs: list = field(default_factory=list)
    python_paths: list = field(default_factory=list)
    long_tests: list = field(default_factory=list)
    public: str = ""

    def tests(self) -> list[str]:
        return cocotb_tests(self.folder / f"{self.test_module}.py")


@dataclass
class Outcome:
    bench: str
    test: str
    status: str
    detail: str = ""
    log: Path | None = None
    cpu_seconds: float = 0.0

    @property
    def passed(self) -> bool:
        return self.status == "passed"


def load_benches() -> dict[str, Bench]:
    benches = {}
    for path in sorted(BENCHES.glob("*/bench.py")):
        name = path.parent.name
        spec = importlib.util.spec_from_file_location(f"bench_decl_{name}", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        declared = getattr(module, "BENCH", None)
        if not isinstance(declared, dict):
            raise BenchError(f"{path} defines no BENCH dict")
        missing = REQUIRED_KEYS - declared.keys()
        unknown = declared.keys() - REQUIRED_KEYS - OPTIONAL_KEYS
        if missing or unknown:
            raise BenchError(
                f"{path}: missing keys {sorted(missing)}, unknown keys {sorted(unknown)}"
            )
        options = dict(declared)
        if "timescale" in options:
            options["timescale"] = tuple(options["timescale"])
        benches[name] = Bench(name=name, folder=path.parent, **options)
    return benches


def cocotb_tests(path: Path) -> list[str]:
    """Names of the cocotb tests in a module, found by reading it rather than importing it."""
    if not path.exists():
        raise BenchError(f"test module {path} does not exist")
    tree = ast.parse(path.read_text(), filename=str(path))
    names = []
    for node in tree.body:
        if isinstance(node, (ast.AsyncFunctionDef, ast.FunctionDef)):
            for decorator in node.decorator_list:
                target = decorator.func if isinstance(decorator, ast.Call) else decorator
                if ast.unparse(target) in ("cocotb.test", "test"):
                    names.append(node.name)
    return names


def known_issues() -> dict[tuple[str, str], str]:
    """Known failing tests as (bench, test) -> reason, from dv/known_issues.txt."""
    issues = {}
    if not KNOWN_ISSUES.exists():
        return issues
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            raise BenchError(f"{KNOWN_ISSUES}:{number}: want 'bench test reason', got {line!r}")
        issues[(words[0], words[1])] = words[2]
    return issues


def read_filelist(path: Path, rtl_dir: Path | None = None) -> list[Path]:
    """Source files of a .f list, whose paths count from the repository root."""
    sources = []
    if not path.exists():
        raise BenchError(f"file list {path} does not exist")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        if not line:
            continue
        if line.startswith(("-", "+")):
            raise BenchError(f"{path}:{number}: options are not supported in file lists: {line}")
        source = ROOT / line
        if rtl_dir is not None and Path(line).parts[0] == "rtl":
            source = rtl_dir.joinpath(*Path(line).parts[1:])
        if not source.exists():
            raise BenchError(f"{path}:{number} names {line}, which does not exist")
        sources.append(source)
    return sources


def bench_sources(bench: Bench, rtl_dir: Path | None = None) -> list[Path]:
    sources = read_filelist(ROOT / bench.filelist, rtl_dir)
    for extra in [*bench.extra_sources, *([bench.public] if bench.public else [])]:
        source = bench.folder / extra
        if not source.exists():
            raise BenchError(f"bench {bench.name} names {extra}, which does not exist")
        sources.append(source)
    return sources


def processor_seconds() -> float:
    """Processor time of this process's finished children, the simulators and compilers it waited for."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def read_test_times() -> dict[tuple[str, str], tuple[float, float | None]]:
    """(wall seconds, processor seconds or None) of each test in a past run, from dv/test_times.tsv."""
    times = {}
    if not TEST_TIMES.exists():
        return times
    for number, line in enumerate(TEST_TIMES.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split()
        try:
            times[(words[0], words[1])] = (float(words[2]), float(words[3]) if len(words) > 3 else None)
        except (IndexError, ValueError):
            raise BenchError(f"{TEST_TIMES}:{number}: want 'bench test seconds [processor seconds]', "
                             f"got {line!r}") from None
    return times


def expected_times() -> dict[tuple[str, str], float]:
    """Seconds that each test took in a past run, to order the runs.

    The processor time is taken where the file has it, because on a shared machine the wall time
    says more about the load than about the test.
    """
    return {key: wall if cpu is None else cpu for key, (wall, cpu) in read_test_times().items()}


def expected_time(times: dict[tuple[str, str], float], bench: Bench, test: str) -> float:
    """A test's past time; a new test is given the longest of its bench, or a tenth of its limit."""
    if (bench.name, test) in times:
        return times[(bench.name, test)]
    known = [seconds for (name, _), seconds in times.items() if name == bench.name]
    return max(known) if known else bench.timeout / 10


def build_weight(bench: Bench) -> int:
    """Bytes of HDL that a bench compiles, a rough guide to how long it builds."""
    try:
        return sum(source.stat().st_size for source in bench_sources(bench))
    except BenchError:
        return 0


def defined_modules(sources: list[Path]) -> set[str]:
    defined = set()
    for source in sources:
        defined.update(re.findall(r"^\s*module\s+(\w+)", source.read_text(errors="replace"), re.M))
    return defined


def cover_point_sources(sources: list[Path]) -> list[Path]:
    """The test plan's cover point files whose bind target is a module of the bench."""
    defined = defined_modules(sources)
    chosen = []
    for cover in sorted(COVER_POINTS.glob("*.sv")):
        targets = re.findall(r"^bind\s+(\w+)", cover.read_text(), re.M)
        if not targets:
            raise BenchError(f"{cover} binds into no module")
        if all(target in defined for target in targets):
            chosen.append(cover)
    return chosen


def build_dir_for(bench: Bench, build_root: Path | None = None, coverage: bool = False) -> Path:
    """The bench's own folder, which holds its runs; build() places the model beside it."""
    root = build_root or ROOT / "build"
    return root / "cov" / bench.name if coverage else root / bench.name


def build_settings(bench: Bench, rtl_dir: Path | None = None, coverage: bool = False) -> tuple[list[Path], list[str]]:
    """Sources and Verilator options of a bench's model."""
    sources = [source.resolve() for source in bench_sources(bench, rtl_dir)]
    build_args = ["--assert", "-Wno-fatal", *RANDOM_STATE_ARGS, *bench.build_args]
    if "bk_reset_stage" in defined_modules(sources):
        sources.append(RESET_START)
    if coverage:
        build_args += COVERAGE_ARGS
        sources += cover_point_sources(sources)
    return sources, build_args


def _settings_json(bench: Bench, sources: list[Path], build_args: list[str], waves: bool) -> bytes:
    """Everything that goes into a build except file contents, as canonical JSON."""
    settings = {
        "toplevel": bench.toplevel,
        "parameters": bench.parameters,
        "defines": bench.defines,
        "timescale": bench.timescale,
        "build_args": build_args,
        "waves": waves,
        "sources": [str(source) for source in sources],
    }
    if bench.public:
        settings["named_public"] = True
        settings["opt_fast"] = NAMED_PUBLIC_OPT_FAST
    return json.dumps(settings, sort_keys=True, default=str).encode()


def model_key(bench: Bench, sources: list[Path], build_args: list[str], waves: bool) -> str:
    """Names a model by everything that goes into its build except file contents.

    Benches with the same toplevel, sources, parameters, defines, timescale and options (the
    top-level benches in the chain harness, for example) get the same key and share one model.
    """
    digest = hashlib.sha256(_settings_json(bench, sources, build_args, waves)).hexdigest()
    return f"{bench.toplevel}-{digest[:12]}"


def _verilator_runner(timeout: int):
    from cocotb_tools.runner import Verilator

    class TimedVerilator(Verilator):
        def _get_sim_cmd_prefix(self):
            return ["timeout", "--kill-after=10", str(timeout)]

        # The stock runner raises on any exit code, which loses the code that tells a time-out
        def _execute_cmds(self, cmds, cwd, stdout=None):
            for cmd in cmds:
                result = subprocess.run(
                    cmd,
                    cwd=cwd,
                    env=self.env,
                    check=False,
                    stdout=stdout,
                    stderr=None if stdout is None else subprocess.STDOUT,
                )
                if result.returncode != 0:
                    raise subprocess.CalledProcessError(result.returncode, cmd)

    return TimedVerilator()


def _named_public_only(runner):
    """Drops the stock runner's --public-flat-rw, so only the signals of the bench's control file are public.

    Every signal public keeps the simulator from inlining and folding, which made the top-level model
    several times slower.
    """
    stock_build_command = runner._build_command

    def build_command():
        commands = stock_build_command()
        commands[0] = [word for word in commands[0] if word != "--public-flat-rw"]
        commands[1] = [*commands[1], f"OPT_FAST={NAMED_PUBLIC_OPT_FAST}"]
        return commands

    runner._build_command = build_command
    return runner


def _stamp(bench: Bench, sources: list[Path], build_args: list[str], waves: bool) -> str:
    digest = hashlib.sha256()
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True)
    digest.update(version.stdout.encode())
    digest.update(_settings_json(bench, sources, build_args, waves))
    for source in sources:
        digest.update(source.read_bytes())
    return digest.hexdigest()


@contextlib.contextmanager
def _locked(folder: Path, mode: int = fcntl.LOCK_EX):
    """Builds hold the bench folder alone; runs share it, so no build replaces a model in use."""
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / ".lock", "a") as handle:
        fcntl.flock(handle, mode)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def build(
    bench: Bench,
    build_dir: Path,
    rtl_dir: Path | None = None,
    coverage: bool = False,
    waves: bool = False,
) -> Path:
    """Builds the bench's model once; later calls with the same inputs reuse it.

    Returns the model folder, which every bench with the same build shares.
    """
    sources, build_args = build_settings(bench, rtl_dir, coverage)
    model_dir = build_dir.parent / "models" / model_key(bench, sources, build_args, waves)
    stamp = _stamp(bench, sources, build_args, waves)
    stamp_file = model_dir / "build.stamp"
    failed_file = model_dir / "build.failed"
    log = model_dir / "build.log"

    # A current model is taken under a shared lock, so a bench can start while others run on it
    with _locked(model_dir, fcntl.LOCK_SH):
        if stamp_file.exists() and stamp_file.read_text() == stamp:
            return model_dir
    with _locked(model_dir):
        if stamp_file.exists() and stamp_file.read_text() == stamp:
            return model_dir
        if failed_file.exists() and failed_file.read_text() == stamp:
            raise BuildError(f"bench {bench.name} did not build (see {log})\n{tail(log)}")
        stamp_file.unlink(missing_ok=True)
        failed_file.unlink(missing_ok=True)
        shutil.rmtree(model_dir / "obj", ignore_errors=True)

        runner = _verilator_runner(bench.timeout)
        if bench.public:
            _named_public_only(runner)
        # Every bench compiles the same simulator runtime, so a compiler cache pays off where one exists
        if shutil.which("ccache") and "OBJCACHE" not in os.environ:
            os.environ["OBJCACHE"] = "ccache"
            os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        try:
            runner.build(
                sources=sources,
                hdl_toplevel=bench.toplevel,
                parameters=bench.parameters,
                defines=bench.defines,
                build_args=build_args,
                build_dir=model_dir / "obj",
                timescale=bench.timescale,
                waves=waves,
                log_file=log,
            )
        except (subprocess.CalledProcessError, RuntimeError, SystemExit) as error:
            failed_file.write_text(stamp)
            raise BuildError(f"bench {bench.name} did not build: {error}\n{tail(log)}") from None
        stamp_file.write_text(stamp)
    return model_dir


def run_test(
    bench: Bench,
    test: str,
    build_dir: Path,
    model_dir: Path,
    seed: int,
    waves: bool = False,
) -> Outcome:
    """Runs one cocotb test of a built bench and reads its verdict from the results file.

    The run goes into the bench folder and uses the model folder that build() returned.
    """
    test_dir = build_dir / "runs" / test
    shutil.rmtree(test_dir, ignore_errors=True)
    test_dir.mkdir(parents=True)
    results = test_dir / "results.xml"
    log = test_dir / "sim.log"
    runner = _verilator_runner(bench.timeout)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *bench.plusargs]

    exit_code = 0
    cpu_before = processor_seconds()
    # The runner hands its own sys.path to the simulator as PYTHONPATH, so the bench folder goes first.
    # It also exits on failures by itself when it sees it runs under pytest, which we want to judge,
    # and cocotb takes COVERAGE to mean coverage of the Python test code.
    saved_path = list(sys.path)
    extra_paths = [str((bench.folder / folder).resolve()) for folder in bench.python_paths]
    sys.path[:0] = [str(bench.folder), *extra_paths, str(ROOT / "dv")]
    saved = {name: os.environ.pop(name, None) for name in (*HIDDEN_FROM_SIMULATOR, *SIMULATOR_THREADS)}
    os.environ.update({name: saved[name] or value for name, value in SIMULATOR_THREADS.items()})
    try:
        with _locked(model_dir, fcntl.LOCK_SH):
            runner.test(
                test_module=bench.test_module,
                hdl_toplevel=bench.toplevel,
                hdl_toplevel_lang="verilog",
                test_filter=rf"^(.*\.)?{test}(/.*)?$",
                seed=seed,
                plusargs=plusargs,
                build_dir=model_dir / "obj",
                test_dir=test_dir,
                results_xml=str(results),
                waves=waves,
                log_file=log,
            )
    except SystemExit as error:
        exit_code = error.code if isinstance(error.code, int) else 1
    finally:
        sys.path[:] = saved_path
        for name in SIMULATOR_THREADS:
            os.environ.pop(name, None)
        os.environ.update({name: value for name, value in saved.items() if value is not None})

    cpu_seconds = processor_seconds() - cpu_before
    (test_dir / "cpu_seconds").write_text(f"{cpu_seconds:.1f}\n")
    if exit_code in TIMEOUT_EXIT_CODES:
        return Outcome(bench.name, test, "timeout", f"wall-clock limit of {bench.timeout} s", log, cpu_seconds)
    status, detail = read_results(results, test)
    if status == "passed" and exit_code != 0:
        status, detail = "error", f"the simulator exited with {exit_code}"
    return Outcome(bench.name, test, status, detail, log, cpu_seconds)


def read_results(results: Path, test: str) -> tuple[str, str]:
    """Verdict of one test from a cocotb results file; anything missing or unread is an error."""
    if not results.exists():
        return "error", "no results file was written"
    try:
        tree = ET.parse(results)
    except ET.ParseError as error:
        return "error", f"results file does not parse: {error}"
    cases = [
        case
        for case in tree.iter("testcase")
        if case.get("name") == test or case.get("name", "").startswith(f"{test}/")
    ]
    if not cases:
        return "error", f"the results file holds no run of {test}"
    for case in cases:
        for verdict in ("failure", "error"):
            found = case.find(verdict)
            if found is not None:
                message = found.get("message") or (found.text or "").strip()
                return "failed", f"{case.get('name')}: {message}"
        if case.find("skipped") is not None:
            return "error", f"{case.get('name')} was skipped"
    return "passed", ""


def select(benches: dict[str, Bench], bench_filter: str, testcase: str,
           long: bool = False) -> list[tuple[Bench, str]]:
    """(bench, test) pairs named by the BENCH and TESTCASE filters; an empty filter takes all.

    A bench's long tests are left out unless long is set or TESTCASE names them.
    """
    wanted_benches = {name for name in bench_filter.replace(",", " ").split()}
    wanted_tests = {name for name in testcase.replace(",", " ").split()}
    unknown = wanted_benches - benches.keys()
    if unknown:
        raise BenchError(f"no bench named {', '.join(sorted(unknown))}")
    chosen = []
    for name, bench in sorted(benches.items()):
        if wanted_benches and name not in wanted_benches:
            continue
        tests = bench.tests()
        if not tests:
            raise BenchError(f"bench {name} holds no cocotb test")
        for test in tests:
            if wanted_tests and test not in wanted_tests:
                continue
            if test in bench.long_tests and not long and test not in wanted_tests:
                continue
            chosen.append((bench, test))
    found = {test for _, test in chosen}
    if wanted_tests - found:
        raise BenchError(f"no test named {', '.join(sorted(wanted_tests - found))}")
    return chosen


def tail(path: Path, lines: int = 40) -> str:
    if not path.exists():
        return "(no log)"
    return "\n".join(path.read_text(errors="replace").splitlines()[-lines:])
