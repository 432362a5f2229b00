"""Builds the message unit testbench with Verilator and runs its cocotb tests."""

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
    RTL / "msg" / "tcl_msg_unit.sv",
    *tcl_runner.TB_SOURCES,
    HERE / "tb_msg.sv",
]

BUILD_ARGS = tcl_runner.BUILD_ARGS + ["--build-jobs", "2"]

BUILDS = {
    "ports4": {"Ports": 4},
    "ports1": {"Ports": 1},
    "ports8": {"Ports": 8},
}

TESTS = [
    ("ports4", "intx_aggregation", 501),
    ("ports4", "record_backpressure", 502),
    ("ports1", "intx_aggregation", 511),
    ("ports1", "record_backpressure", 512),
    ("ports8", "intx_aggregation", 521),
    ("ports8", "record_backpressure", 522),
]


def build_dir(build):
    worker = os.environ.get("PYTEST_XDIST_WORKER")
    name = f"{build}-{worker}" if worker else build
    return ROOT / "build" / "unit_msg" / name


_runners = {}


def build(build_name):
    if build_name not in _runners:
        runner = get_runner("verilator")
        runner.build(
            sources=SOURCES,
            includes=[RTL],
            hdl_toplevel="tb_msg",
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
    [pytest.param(b, t, s, id=f"{b}-{t}") for b, t, s in TESTS],
)
def test_msg(build_name, testcase, seed):
    runner = build(build_name)
    results = runner.test(
        hdl_toplevel="tb_msg",
        test_module="msg_tests",
        testcase=testcase,
        build_dir=build_dir(build_name),
        seed=seed,
        plusargs=tcl_runner.PLUSARGS + [f"+verilator+seed+{seed}"],
        results_xml=str(build_dir(build_name) / f"{testcase}.xml"),
        log_file=build_dir(build_name) / f"{testcase}.log",
    )
    tcl_runner.check_results(results)
