"""Builds the inbound path unit bench with Verilator and runs its cocotb tests."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import tcl_runner  # noqa: E402

BUILDS = {
    "data512": {"DATA_BITS": 512},
    "data256": {"DATA_BITS": 256},
}

TESTS = [
    ("data512", "reads_every_size", ()),
    ("data512", "writes_and_reads", ()),
    ("data512", "read_byte_enables", ()),
    ("data512", "messages_in_posted_order", ()),
    ("data512", "error_messages_on_arrival", ()),
    ("data512", "record_withdrawn_at_containment", ()),
    ("data512", "unsupported_and_malformed", ()),
    ("data512", "axi_errors", ()),
    ("data512", "axi_decerr", ()),
    ("data512", "containment_with_dma_in_flight", ()),
    ("data512", "reset_in_traffic", ()),
    ("data512", "throughput_64", ()),
    ("data512", "throughput_512", ()),
    ("data512", "throughput_4096", ()),
    ("data512", "throughput_4096_mps128", ()),
    ("data512", "write_throughput_128", ()),
    ("data512", "write_throughput_512", ()),
    ("data512", "dma_weights", ()),
    ("data512", "posted_pass_blocked_reads", ()),
    ("data512", "posted_queue_fills", ()),
    ("data512", "write_depth_slow_b_128", ()),
    ("data512", "write_depth_slow_b_256", ()),
    ("data512", "write_depth_slow_b_512", ()),
    ("data512", "ordered_writes_two_slaves", ()),
    ("data512", "unordered_writes_two_slaves", ()),
    ("data512", "ordered_write_throughput", ()),
    ("data512", "ordered_write_throughput_one_granule", ()),
    ("data512", "ordered_write_throughput_4k_granule", ()),
    ("data512", "slot_reads_alternating_512", ()),
    ("data512", "slot_reads_alternating_4096", ()),
    ("data512", "slot_reads_two_slaves", ()),
    ("data512", "contain_slow_read_release", ()),
    ("data512", "ar_refused_holds_ports", ()),
    ("data256", "reads_every_size", ()),
    ("data256", "writes_and_reads", ()),
    ("data256", "axi_errors", ()),
    ("data256", "error_messages_on_arrival", ()),
    ("data256", "throughput_4096", ()),
    ("data256", "slot_reads_two_slaves", ()),
    ("data256", "posted_queue_fills", ()),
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


BENCH = tcl_runner.SharedBuilds("unit_inbound", "tb_inbound", "inbound_tests", sources(), BUILDS,
                                env={"PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT / "dv")])})


@pytest.mark.parametrize(
    "build_name,testcase",
    [pytest.param(b, t, marks=m, id=f"{b}-{t}") for b, t, m in TESTS],
)
def test_inbound(build_name, testcase):
    BENCH.run(build_name, testcase, 1)
