"""Builds the error log and containment testbench with Verilator and runs its cocotb tests."""

import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

import tcl_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"
sys.path.insert(0, str(HERE))

SOURCES = [
    RTL / "tcl_pkg.sv",
    *tcl_runner.read_file_list("rtl/tcl_common.f"),
    *tcl_runner.read_file_list("rtl/tcl_asap7_models.f"),
    RTL / "port" / "tcl_err_log.sv",
    RTL / "port" / "tcl_contain.sv",
    *tcl_runner.TB_SOURCES,
    HERE / "tb_contain.sv",
]

BUILD_ARGS = tcl_runner.BUILD_ARGS + ["--build-jobs", "2"]

# The 32-tag build keeps the walks short; the 256-tag build checks the answer-time bound at the
# default tag count and is marked slow.
BUILDS = {
    "tags32": {"Tags": 32},
    "tags256": {"Tags": 256},
}

TESTS = [
    ("tags32", "error_records", 401, ()),
    ("tags32", "contain_triggers", 402, ()),
    ("tags32", "flush_walk", 403, ()),
    ("tags32", "release_rules", 404, ()),
    ("tags32", "event_records", 405, ()),
    ("tags256", "flush_walk", 411, (pytest.mark.slow,)),
]


def build_dir(build):
    worker = os.environ.get("PYTEST_XDIST_WORKER")
    name = f"{build}-{worker}" if worker else build
    return ROOT / "build" / "unit_contain" / name


_runners = {}


def build(build_name):
    if build_name not in _runners:
        runner = get_runner("verilator")
        runner.build(
            sources=SOURCES,
            includes=[RTL],
            hdl_toplevel="tb_contain",
            parameters=BUILDS[build_name],
            build_args=BUILD_ARGS,
            build_dir=build_dir(build_name),
            always=True,
            log_file=build_dir(build_name) / "build.log",
        )
        _runners[build_name] = runner
    return _runners[build_name]


@pytest.mark.parametrize(
    "build_name,testcase,seed",
    [pytest.param(b, t, s, marks=m, id=f"{b}-{t}") for b, t, s, m in TESTS],
)
def test_contain(build_name, testcase, seed):
    runner = build(build_name)
    results = runner.test(
        hdl_toplevel="tb_contain",
        test_module="contain_tests",
        testcase=testcase,
        build_dir=build_dir(build_name),
        seed=seed,
        plusargs=tcl_runner.PLUSARGS + [f"+verilator+seed+{seed}"],
        results_xml=str(build_dir(build_name) / f"{testcase}.xml"),
        log_file=build_dir(build_name) / f"{testcase}.log",
    )
    tcl_runner.check_results(results)
