"""Builds the inbound path unit bench with Verilator and runs its cocotb tests."""

import fcntl
import hashlib
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import tcl_runner  # noqa: E402

BUILD_ARGS = tcl_runner.BUILD_ARGS + ["--build-jobs", "2"]

BUILDS = {
    "data512": {"DATA_BITS": 512},
    "data256": {"DATA_BITS": 256},
}

TESTS = [
    ("data512", "reads_every_size"),
    ("data512", "writes_and_reads"),
    ("data512", "messages_in_posted_order"),
    ("data512", "unsupported_and_malformed"),
    ("data512", "axi_errors"),
    ("data512", "axi_decerr"),
    ("data512", "containment_with_dma_in_flight"),
    ("data512", "reset_in_traffic"),
    ("data512", "throughput_64"),
    ("data512", "throughput_512"),
    ("data512", "throughput_4096"),
    ("data512", "throughput_4096_mps128"),
    ("data512", "write_throughput_128"),
    ("data512", "write_throughput_512"),
    ("data512", "dma_weights"),
    ("data512", "posted_pass_blocked_reads"),
    ("data512", "write_depth_slow_b_128"),
    ("data512", "write_depth_slow_b_256"),
    ("data512", "write_depth_slow_b_512"),
    ("data512", "ordered_writes_two_slaves"),
    ("data512", "unordered_writes_two_slaves"),
    ("data512", "ordered_write_throughput"),
    ("data512", "ordered_write_throughput_one_granule"),
    ("data512", "ordered_write_throughput_4k_granule"),
    ("data512", "slot_reads_alternating_512"),
    ("data512", "slot_reads_alternating_4096"),
    ("data512", "slot_reads_two_slaves"),
    ("data512", "contain_slow_read_release"),
    ("data256", "reads_every_size"),
    ("data256", "writes_and_reads"),
    ("data256", "axi_errors"),
    ("data256", "throughput_4096"),
    ("data256", "slot_reads_two_slaves"),
]


def sources():
    files = tcl_runner.read_file_list("rtl/tcl_asap7_models.f")
    files += tcl_runner.read_file_list("rtl/tcl_common.f")
    return [ROOT / "rtl" / "tcl_pkg.sv", ROOT / "rtl" / "inbound" / "tcl_ib_pkg.sv", *files,
            ROOT / "rtl" / "port" / "tcl_rx_parser.sv",
            ROOT / "rtl" / "inbound" / "tcl_ib_np_lane.sv",
            ROOT / "rtl" / "inbound" / "tcl_ib_engine.sv",
            ROOT / "rtl" / "inbound" / "tcl_ib_completer.sv",
            ROOT / "rtl" / "inbound" / "tcl_dma_master.sv",
            *tcl_runner.TB_SOURCES,
            HERE / "tb_ib_port.sv",
            HERE / "tb_inbound.sv"]


def build_dir(build):
    return ROOT / "build" / "unit_inbound" / build


def build(build_name):
    """Build once per source state, under a lock shared by the pytest-xdist workers."""
    folder = build_dir(build_name)
    folder.mkdir(parents=True, exist_ok=True)
    digest = hashlib.sha256()
    for source in sources() + [ROOT / "rtl" / "tcl_typedef.svh"]:
        digest.update(source.read_bytes())
    digest.update(repr((BUILDS[build_name], BUILD_ARGS)).encode())
    stamp = folder / "build.stamp"
    runner = get_runner("verilator")
    with open(folder / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not stamp.is_file() or stamp.read_text() != digest.hexdigest():
            stamp.unlink(missing_ok=True)
            runner.build(
                sources=sources(),
                includes=[ROOT / "rtl"],
                hdl_toplevel="tb_inbound",
                parameters=BUILDS[build_name],
                build_args=BUILD_ARGS,
                build_dir=folder,
                always=True,
                log_file=folder / "build.log",
            )
            stamp.write_text(digest.hexdigest())
    return runner


@pytest.mark.parametrize("build_name,testcase", TESTS, ids=[f"{b}-{t}" for b, t in TESTS])
def test_inbound(build_name, testcase):
    runner = build(build_name)
    results = runner.test(
        test_module="inbound_tests",
        hdl_toplevel="tb_inbound",
        testcase=testcase,
        seed=1,
        plusargs=tcl_runner.PLUSARGS + ["+verilator+seed+1"],
        hdl_toplevel_lang="verilog",
        build_dir=build_dir(build_name),
        test_dir=build_dir(build_name) / testcase,
        results_xml=str(build_dir(build_name) / testcase / "results.xml"),
        log_file=build_dir(build_name) / testcase / "sim.log",
        extra_env={"PYTHONPATH": str(HERE)},
    )
    tcl_runner.check_results(results)
