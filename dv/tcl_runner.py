"""Verilator builds and cocotb runs for the pytest suites under dv/."""

import fcntl
import hashlib
import os
import re
import shutil
import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner as cocotb_runner

REPO = Path(__file__).resolve().parent.parent
BUILD = REPO / "build"

# cocotb compiles each model with a fixed make -j; keep it small because
# pytest-xdist already runs one build per worker.
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("TCL_BUILD_JOBS", "2"))

# Every build compiles the same Verilator runtime, so compiles go through
# ccache where it is installed, with its cache inside the build folder.
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))

# Verilator options of every test build. rst_ni appears in the disable iff
# clauses of the assertions, which Verilator counts as a synchronous use of an
# asynchronous reset, so SYNCASYNCNET is waived here as in make lint.
BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-SYNCASYNCNET",
    "-O3",
]

# Line, branch and cover point counts come from the same runs as the tests.
# The mutant copies build without them (TCL_COVERAGE=0).
COVERAGE = os.environ.get("TCL_COVERAGE", "1") != "0"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"] if COVERAGE else []
COVERAGE_DIR = Path(os.environ.get("TCL_COVERAGE_DIR", BUILD / "coverage"))
BUILD_ARGS += COVERAGE_ARGS

# Random initial state of every variable, from the simulation seed
PLUSARGS = ["+verilator+rand+reset+2"]

# Testbench tops instantiate tcl_tb_assert_gate next to the design
TB_SOURCES = [REPO / "dv" / "common" / "tcl_tb_assert_gate.sv"]


def pick_seed(listed):
    """The seed of one run. TCL_SEED, set by make regress, replaces the seed a test lists."""
    return int(os.environ.get("TCL_SEED", listed))


def coverage_plusargs(suite, name):
    """Plusargs that send one run's coverage data to its own file.

    The .want file beside it records that the run was started, so make coverage can tell a
    run that wrote no data from one that never ran.
    """
    if not COVERAGE:
        return []
    path = COVERAGE_DIR / suite / f"{name}.dat"
    path.parent.mkdir(parents=True, exist_ok=True)
    path.unlink(missing_ok=True)
    path.with_suffix(".want").write_text("")
    return [f"+verilator+coverage+file+{path}"]


def check_coverage(suite, name):
    if COVERAGE and not (COVERAGE_DIR / suite / f"{name}.dat").is_file():
        raise AssertionError(f"{suite}/{name}: the run wrote no coverage data")


def fingerprint(sources, *settings):
    digest = hashlib.sha256(repr(settings).encode())
    for source in sources:
        source = Path(source)
        digest.update(str(source).encode())
        digest.update(source.read_bytes() if source.is_file() else b"missing")
    return digest.hexdigest()


def shared_build(build_dir, digest, build):
    """Run build() once per source state, under a lock shared by the pytest-xdist workers."""
    build_dir = Path(build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    stamp = build_dir / "fingerprint"
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.is_file() and stamp.read_text() == digest:
            return
        stamp.unlink(missing_ok=True)
        build()
        stamp.write_text(digest)


def read_file_list(path):
    """Sources named by a .f file, one path a line relative to the repository."""
    sources = []
    for line in (REPO / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-") or line.startswith("+"):
            raise ValueError(f"{path}: option lines are not supported: {line}")
        source = REPO / line
        if not source.is_file():
            raise FileNotFoundError(f"{path}: {line} does not exist")
        sources.append(source)
    return sources


def check_results(results_xml):
    """Fail unless the results file lists at least one test and no failure."""
    results_xml = Path(results_xml)
    if not results_xml.is_file():
        raise AssertionError(f"no results file {results_xml}")
    tests = 0
    failed = 0
    for suite in ElementTree.parse(results_xml).getroot().iter("testsuite"):
        tests += int(suite.get("tests", 0))
        failed += int(suite.get("failures", 0)) + int(suite.get("errors", 0))
    for case in ElementTree.parse(results_xml).getroot().iter("testcase"):
        if case.find("skipped") is not None:
            raise AssertionError(f"{case.get('name')} was skipped")
    if tests == 0:
        raise AssertionError(f"{results_xml} holds no test")
    if failed:
        raise AssertionError(f"{failed} of {tests} cocotb tests failed")


def exact_filter(testcase):
    """Match exactly the named test. The runner's own testcase filter also takes any name
    that ends in it, so throughput_512 would run write_throughput_512 as well."""
    if testcase is None:
        return None
    return rf"\.{re.escape(testcase)}$"


def run(
    test_file,
    toplevel,
    name,
    file_lists=(),
    sources=(),
    parameters=None,
    testcase=None,
    seed=1,
    build_args=(),
    plusargs=(),
    timescale=("1ns", "1ps"),
):
    """Build toplevel into build/<suite>/<name> and run the cocotb tests of test_file.

    <suite> is the folder of test_file below dv/, so every suite keeps its
    own builds. Sources come from the .f lists first, then the extra files.
    """
    test_path = Path(test_file).resolve()
    suite = test_path.parent.relative_to(REPO / "dv")
    build_dir = BUILD / suite / name
    if str(test_path.parent) not in sys.path:
        sys.path.insert(0, str(test_path.parent))

    all_sources = []
    for file_list in file_lists:
        all_sources += read_file_list(file_list)
    all_sources += [Path(source).resolve() for source in sources] + TB_SOURCES

    runner = cocotb_runner.get_runner("verilator")
    args = BUILD_ARGS + list(build_args)
    digest = fingerprint(all_sources + [REPO / "rtl" / "tcl_typedef.svh"], toplevel,
                         parameters, args, timescale)
    shared_build(build_dir, digest, lambda: runner.build(
        sources=all_sources,
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=args,
        build_dir=build_dir,
        timescale=timescale,
        always=True,
        log_file=build_dir / "build.log",
    ))
    run_seed = pick_seed(seed)
    run_name = f"{name}-s{run_seed}"
    results = runner.test(
        test_module=test_path.stem,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_filter=exact_filter(testcase),
        seed=run_seed,
        plusargs=PLUSARGS + [f"+verilator+seed+{run_seed}"] + list(plusargs)
        + coverage_plusargs(str(suite).replace("/", "_"), run_name),
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / f"{run_name}.xml"),
        log_file=build_dir / f"{run_name}.log",
    )
    check_results(results)
    check_coverage(str(suite).replace("/", "_"), run_name)
    return results


class SharedBuilds:
    """Models of one unit bench, built once per build name and source state.

    Every pytest-xdist worker uses the one model in build/<suite>/<build>; the first worker to
    need it builds it under a lock while the others wait.
    """

    def __init__(self, suite, toplevel, test_module, sources, builds, includes=(), env=None):
        self.suite = suite
        self.toplevel = toplevel
        self.test_module = test_module
        self.sources = list(sources)
        self.builds = builds
        self.includes = list(includes) or [REPO / "rtl"]
        self.env = env or {}

    def build_dir(self, build_name):
        return BUILD / self.suite / build_name

    def runner(self, build_name):
        runner = cocotb_runner.get_runner("verilator")
        args = BUILD_ARGS + ["--build-jobs", "2"]
        headers = sorted((REPO / "rtl").rglob("*.svh"))
        digest = fingerprint(self.sources + headers, self.toplevel, self.builds[build_name],
                             args)
        folder = self.build_dir(build_name)
        shared_build(folder, digest, lambda: runner.build(
            sources=self.sources,
            includes=self.includes,
            hdl_toplevel=self.toplevel,
            parameters=self.builds[build_name],
            build_args=args,
            build_dir=folder,
            always=True,
            log_file=folder / "build.log",
        ))
        return runner

    def run(self, build_name, testcase, listed_seed, extra_env=None):
        """Run one cocotb test on its build and fail unless it passed."""
        folder = self.build_dir(build_name)
        run_seed = pick_seed(listed_seed)
        run_name = f"{build_name}-{testcase}-s{run_seed}"
        run_dir = folder / run_name
        run_dir.mkdir(parents=True, exist_ok=True)
        env = dict(self.env)
        env.update(extra_env or {})
        results = self.runner(build_name).test(
            hdl_toplevel=self.toplevel,
            hdl_toplevel_lang="verilog",
            test_module=self.test_module,
            test_filter=exact_filter(testcase),
            build_dir=folder,
            test_dir=run_dir,
            seed=run_seed,
            plusargs=PLUSARGS + [f"+verilator+seed+{run_seed}"]
            + coverage_plusargs(self.suite, run_name),
            extra_env=env,
            results_xml=str(run_dir / "results.xml"),
            log_file=run_dir / "sim.log",
        )
        check_results(results)
        check_coverage(self.suite, run_name)
