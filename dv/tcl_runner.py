"""Verilator builds and cocotb runs for the pytest suites under dv/."""

import os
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

# Random initial state of every variable, from the simulation seed
PLUSARGS = ["+verilator+rand+reset+2"]

# Testbench tops instantiate tcl_tb_assert_gate next to the design
TB_SOURCES = [REPO / "dv" / "common" / "tcl_tb_assert_gate.sv"]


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
    runner.build(
        sources=all_sources,
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=BUILD_ARGS + list(build_args),
        build_dir=build_dir,
        timescale=timescale,
        always=True,
        log_file=build_dir / "build.log",
    )
    results = runner.test(
        test_module=test_path.stem,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        plusargs=PLUSARGS + [f"+verilator+seed+{seed}"] + list(plusargs),
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        log_file=build_dir / "sim.log",
    )
    check_results(results)
    return results


class WorkerBuilds:
    """Models of one unit bench, built once per build name and pytest-xdist worker.

    Each worker keeps its own build folder, build/<suite>/<build>-<worker>, so two workers never
    rebuild one model, and a worker builds a model the first time a test asks for it.
    """

    def __init__(self, suite, toplevel, test_module, sources, builds):
        self.suite = suite
        self.toplevel = toplevel
        self.test_module = test_module
        self.sources = sources
        self.builds = builds
        self.runners = {}

    def build_dir(self, build_name):
        worker = os.environ.get("PYTEST_XDIST_WORKER")
        name = f"{build_name}-{worker}" if worker else build_name
        return BUILD / self.suite / name

    def runner(self, build_name):
        if build_name not in self.runners:
            runner = cocotb_runner.get_runner("verilator")
            runner.build(
                sources=self.sources,
                includes=[REPO / "rtl"],
                hdl_toplevel=self.toplevel,
                parameters=self.builds[build_name],
                build_args=BUILD_ARGS + ["--build-jobs", "2"],
                build_dir=self.build_dir(build_name),
                always=True,
                log_file=self.build_dir(build_name) / "build.log",
            )
            self.runners[build_name] = runner
        return self.runners[build_name]

    def run(self, build_name, testcase, seed):
        """Run one cocotb test on its build and fail unless it passed."""
        build_dir = self.build_dir(build_name)
        results = self.runner(build_name).test(
            hdl_toplevel=self.toplevel,
            test_module=self.test_module,
            testcase=testcase,
            build_dir=build_dir,
            seed=seed,
            plusargs=PLUSARGS + [f"+verilator+seed+{seed}"],
            results_xml=str(build_dir / f"{testcase}.xml"),
            log_file=build_dir / f"{testcase}.log",
        )
        check_results(results)
