"""Builds the tracker unit testbench with Verilator and runs its cocotb tests."""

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
    RTL / "port" / "tcl_tag_free_list.sv",
    RTL / "port" / "tcl_timer_wheel.sv",
    RTL / "port" / "tcl_tag_tracker.sv",
    RTL / "port" / "tcl_admission.sv",
    HERE / "tb_tracker.sv",
]

# One build with 10-bit tags carries the suite. The default build and the largest, whose 10-bit
# free list holds 768 tags, run in make regress because each build adds up to half a minute. The seed
# sets both the random initial state and the stimulus.
BUILDS = {
    "tags512": {"Tags": 512, "BufferKib": 64},
    "tags256": {"Tags": 256, "BufferKib": 64},
    "tags1024": {"Tags": 1024, "BufferKib": 8},
}

REGRESS = pytest.mark.regress

TESTS = [
    ("tags512", "all_owners_every_cycle", 101, ()),
    ("tags512", "mass_expiry_under_full_rate", 102, ()),
    ("tags512", "quarantine_and_reuse", 103, ()),
    ("tags512", "limit_and_ten_bit_tags", 104, ()),
    ("tags512", "reset_in_traffic", 105, ()),
    ("tags512", "admission_random", 106, ()),
    ("tags512", "revisit_when_queue_full", 107, ()),
    ("tags512", "crs_retry_event", 108, ()),
    ("tags512", "answer_meets_hand_free", 109, ()),
    ("tags512", "prescaler_write_mid_tick", 110, ()),
    ("tags512", "void_tags_skip_quarantine", 111, ()),
    ("tags512", "lend_quarantined_tags", 112, ()),
    ("tags512", "limit_one_reuse", 113, ()),
    ("tags512", "empty_short_list_refill", 114, ()),
    ("tags256", "all_owners_every_cycle", 201, (REGRESS,)),
    ("tags256", "mass_expiry_under_full_rate", 202, (REGRESS,)),
    ("tags256", "quarantine_and_reuse", 203, (REGRESS,)),
    ("tags256", "reset_in_traffic", 204, (REGRESS,)),
    ("tags1024", "limit_and_ten_bit_tags", 301, (REGRESS,)),
    ("tags1024", "admission_random", 302, (REGRESS,)),
    ("tags1024", "empty_short_list_refill", 303, (REGRESS,)),
]

BENCH = tcl_runner.SharedBuilds("unit_tracker", "tb_tracker", "tracker_tests", SOURCES, BUILDS)


@pytest.mark.parametrize(
    "build_name,testcase,seed",
    [pytest.param(b, t, s, marks=m, id=f"{b}-{t}") for b, t, s, m in TESTS],
)
def test_tracker(build_name, testcase, seed):
    BENCH.run(build_name, testcase, seed)
