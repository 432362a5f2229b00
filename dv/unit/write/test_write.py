"""Builds the write engine unit testbench with Verilator and runs its cocotb tests."""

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
             "reset_in_traffic", "outputs_ignore_inputs"]
TESTS_256 = ["directed_bursts", "sparse_strobes", "random_traffic", "throughput"]
TESTS = [(512, name) for name in TESTS_512] + [(256, name) for name in TESTS_256]

# The throughput runs are target measurements and run in make regress
REGRESS = {"throughput"}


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
    digest = tcl_runner.fingerprint(sources() + sorted((ROOT / "rtl").rglob("*.svh")),
                                    data_bits, BUILD_ARGS)
    tcl_runner.shared_build(build_dir, digest, lambda: runner.build(
        sources=sources(),
        includes=[ROOT / "rtl"],
        hdl_toplevel="tb_ob_write",
        parameters={"DATA_BITS": data_bits},
        build_dir=build_dir,
        build_args=BUILD_ARGS,
        always=True,
        log_file=build_dir / "build.log",
    ))
    return runner, build_dir


@pytest.mark.parametrize(
    "data_bits,name",
    [pytest.param(d, n, marks=[pytest.mark.regress] if n in REGRESS else [], id=f"data{d}-{n}")
     for d, n in TESTS],
)
def test_write(data_bits, name):
    runner, build_dir = build(data_bits)
    seed = tcl_runner.pick_seed(1)
    run_name = f"data{data_bits}-{name}-s{seed}"
    results = runner.test(
        hdl_toplevel="tb_ob_write",
        hdl_toplevel_lang="verilog",
        test_module="write_tests",
        testcase=name,
        build_dir=build_dir,
        test_dir=build_dir / run_name,
        results_xml=str(build_dir / run_name / "results.xml"),
        seed=seed,
        plusargs=tcl_runner.PLUSARGS + [f"+verilator+seed+{seed}"]
        + tcl_runner.coverage_plusargs("unit_write", run_name),
        extra_env={"TCL_WRITE_DATA_BITS": str(data_bits)},
    )
    tcl_runner.check_results(results)
    tcl_runner.check_coverage("unit_write", run_name)
