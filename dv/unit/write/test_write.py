"""Builds the write engine unit testbench with Verilator and runs its cocotb tests."""

import fcntl
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "dv" / "env"))
sys.path.insert(0, str(HERE))

import tcl_runner  # noqa: E402

BUILD_ARGS = tcl_runner.BUILD_ARGS + ["--build-jobs", "2"]

TESTS_512 = ["directed_bursts", "sparse_strobes", "random_traffic", "early_b", "b_backpressure",
             "throughput", "containment_mid_burst", "cfg_writes", "spec_examples",
             "reset_in_traffic"]
TESTS_256 = ["directed_bursts", "sparse_strobes", "random_traffic", "throughput"]
TESTS = [(512, name) for name in TESTS_512] + [(256, name) for name in TESTS_256]


def sources():
    files = tcl_runner.read_file_list("rtl/tcl_asap7_models.f")
    files += tcl_runner.read_file_list("rtl/tcl_common.f")
    port = ROOT / "rtl" / "port"
    return [ROOT / "rtl" / "tcl_pkg.sv", *files, port / "tcl_ob_write_pack.sv",
            port / "tcl_ob_write_seg.sv", port / "tcl_ob_write_read.sv", port / "tcl_ob_write.sv",
            HERE / "tb_ob_write.sv", *tcl_runner.TB_SOURCES]


def build(data_bits):
    runner = get_runner("verilator")
    build_dir = ROOT / "build" / "unit_write" / f"data{data_bits}"
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f"data{data_bits}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=sources(),
            includes=[ROOT / "rtl"],
            hdl_toplevel="tb_ob_write",
            parameters={"DATA_BITS": data_bits},
            build_dir=build_dir,
            build_args=BUILD_ARGS,
            always=False,
        )
    return runner, build_dir


@pytest.mark.parametrize("data_bits,name", TESTS, ids=[f"data{d}-{n}" for d, n in TESTS])
def test_write(data_bits, name):
    runner, build_dir = build(data_bits)
    results = runner.test(
        hdl_toplevel="tb_ob_write",
        test_module="write_tests",
        testcase=name,
        build_dir=build_dir,
        test_dir=build_dir / name,
        results_xml=str(build_dir / name / "results.xml"),
        seed=1,
        plusargs=tcl_runner.PLUSARGS + ["+verilator+seed+1"],
        extra_env={"TCL_WRITE_DATA_BITS": str(data_bits)},
    )
    tcl_runner.check_results(results)
