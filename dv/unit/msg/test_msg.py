"""Builds the message unit testbench with Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

import pytest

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
    ("ports4", "intx_held_stream", 503),
    ("ports4", "event_fields_at_offer", 504),
    ("ports1", "intx_held_stream", 513),
    ("ports1", "event_fields_at_offer", 514),
    ("ports8", "intx_held_stream", 523),
    ("ports8", "event_fields_at_offer", 524),
]

BENCH = tcl_runner.SharedBuilds("unit_msg", "tb_msg", "msg_tests", SOURCES, BUILDS)


@pytest.mark.parametrize(
    "build_name,testcase,seed",
    [pytest.param(b, t, s, id=f"{b}-{t}") for b, t, s in TESTS],
)
def test_msg(build_name, testcase, seed):
    BENCH.run(build_name, testcase, seed)
