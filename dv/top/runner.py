"""Builds tcl_tb_top once per configuration and runs one cocotb test on it."""

import fcntl
import os
import resource
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.check_results import get_results

from model import BuildConfig
from tcl_runner import (COVERAGE_ARGS, check_coverage, coverage_plusargs, exact_filter,
                        fingerprint, pick_seed)

REPO = Path(__file__).resolve().parents[2]
DV = REPO / "dv"
FILE_LIST = REPO / "rtl" / "tcl_rc.f"
TB_TOP = DV / "tb" / "tcl_tb_top.sv"
ASSERT_GATE = DV / "common" / "tcl_tb_assert_gate.sv"

VERILATOR_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--build-jobs", "2",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-Wno-MULTIDRIVEN",
    "-Wno-SYNCASYNCNET",
] + COVERAGE_ARGS

# The large build spends most of its compile in gcc and runs two short tests, so its C++ is
# compiled without optimisation. The -O0 in CFLAGS follows the Makefile's -Os and wins.
CHEAP_COMPILE_TAG_SLOTS = 8 * 1024
CHEAP_COMPILE_ARGS = ["-CFLAGS", "-O0"]

# Cover points bound into the units
COVER_SOURCES = sorted((DV / "tb").glob("tcl_cover_*.sv"))

# Keep the C++ compile inside the team's two-job share.
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

# A runaway elaboration must fail the test, not exhaust the machine.
BUILD_MEMORY_BYTES = 6 << 30


def _listed_files(path, seen=None):
    seen = set() if seen is None else seen
    files = []
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            nested = REPO / line[3:].strip()
            if nested not in seen:
                seen.add(nested)
                files += _listed_files(nested, seen)
        elif line.startswith(("+", "-")):
            continue
        else:
            files.append(REPO / line)
    return files


def _verilator_args(build):
    args = list(VERILATOR_ARGS)
    if build.ports * build.tags >= CHEAP_COMPILE_TAG_SLOTS:
        args += CHEAP_COMPILE_ARGS
    return args


def _fingerprint(build):
    bench = [FILE_LIST, TB_TOP, ASSERT_GATE, REPO / "rtl" / "tcl_typedef.svh"]
    return fingerprint(_listed_files(FILE_LIST) + bench + COVER_SOURCES,
                       sorted(build.parameters().items()), _verilator_args(build))


def build_dir(build):
    return REPO / "build" / f"top_{build.name}"


def ensure_built(build):
    """Build once per configuration and source state, safe under pytest-xdist."""
    if not FILE_LIST.exists():
        raise AssertionError(f"file list {FILE_LIST.relative_to(REPO)} is missing")
    directory = build_dir(build)
    directory.mkdir(parents=True, exist_ok=True)
    stamp = directory / "fingerprint"
    fingerprint = _fingerprint(build)
    with open(directory.parent / f"top_{build.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == fingerprint:
            return directory
        runner = cocotb_runner.get_runner("verilator")
        limits = resource.getrlimit(resource.RLIMIT_AS)
        resource.setrlimit(resource.RLIMIT_AS, (BUILD_MEMORY_BYTES, limits[1]))
        try:
            _build(runner, build, directory)
        finally:
            resource.setrlimit(resource.RLIMIT_AS, limits)
        stamp.write_text(fingerprint)
    return directory


def _build(runner, build, directory):
    runner.build(
        sources=[TB_TOP, ASSERT_GATE, *COVER_SOURCES],
        hdl_toplevel="tcl_tb_top",
        includes=[REPO / "rtl"],
        parameters=build.parameters(),
        build_args=["-f", str(FILE_LIST)] + _verilator_args(build),
        build_dir=directory,
        cwd=REPO,
        timescale=("1ns", "1ps"),
        log_file=directory / "build.log",
    )


def run(module, testcase, build=None, seed=1, env=None):
    build = build or BuildConfig()
    seed = pick_seed(seed)
    directory = ensure_built(build)
    runner = cocotb_runner.get_runner("verilator")
    run_name = f"{build.name}-{testcase}-s{seed}"
    test_dir = directory / "runs" / f"{testcase}-s{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    extra_env = {
        "TCL_PORTS": str(build.ports),
        "TCL_DATA_BITS": str(build.data_bits),
        "TCL_TAGS": str(build.tags),
        "TCL_BUFFER_KIB": str(build.buffer_kib),
        "TCL_AXI_ID_BITS": str(build.axi_id_bits),
        "PYTHONPATH": os.pathsep.join([str(DV), os.environ.get("PYTHONPATH", "")]),
    }
    extra_env.update(env or {})
    # cocotb's runner exits when a test fails, so the figures are printed on the way out too
    try:
        results = runner.test(
            test_module=f"top.{module}",
            hdl_toplevel="tcl_tb_top",
            hdl_toplevel_lang="verilog",
            test_filter=exact_filter(testcase),
            seed=seed,
            build_dir=directory,
            test_dir=test_dir,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            + coverage_plusargs("top", run_name),
            extra_env=extra_env,
            results_xml=str(test_dir / "results.xml"),
            log_file=test_dir / "sim.log",
        )
    finally:
        log = test_dir / "sim.log"
        if log.exists():
            for line in log.read_text().splitlines():
                if line.startswith("TARGET ") or " TARGET " in line:
                    print(line[line.index("TARGET "):])
    total, failed = get_results(results)
    assert total >= 1, f"{testcase}: no cocotb test ran"
    assert failed == 0, f"{testcase}: failed, see {log.relative_to(REPO)}"
    check_coverage("top", run_name)
