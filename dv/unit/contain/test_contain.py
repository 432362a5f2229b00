"""Builds the error log and containment testbench with Verilator and runs its cocotb tests."""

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
    RTL / "port" / "tcl_err_log.sv",
    RTL / "port" / "tcl_contain.sv",
    *tcl_runner.TB_SOURCES,
    HERE / "tb_contain.sv",
]

# The 32-tag build keeps the walks short; the 256-tag build checks the answer-time bound at the
# default tag count and runs in make regress.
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
    ("tags32", "flush_slow_taker", 406, ()),
    ("tags32", "release_behind_issue", 407, ()),
    ("tags32", "issued_piece_flushed_at_once", 408, ()),
    ("tags256", "flush_walk", 411, (pytest.mark.regress,)),
]

BENCH = tcl_runner.SharedBuilds("unit_contain", "tb_contain", "contain_tests", SOURCES, BUILDS)


@pytest.mark.parametrize(
    "build_name,testcase,seed",
    [pytest.param(b, t, s, marks=m, id=f"{b}-{t}") for b, t, s, m in TESTS],
)
def test_contain(build_name, testcase, seed):
    BENCH.run(build_name, testcase, seed)
