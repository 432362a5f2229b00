"""Builds the reassembly engine unit testbench with Verilator and runs its cocotb tests."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

import tcl_runner  # noqa: E402

# The default build, and the smallest: 256-bit data, 32 tags, 8 KiB of cells, 4-bit IDs
BUILDS = {
    "data512": {"DataBits": 512},
    "min256": {"DataBits": 256, "TagCount": 32, "BufferKib": 8, "AxiIdBits": 4},
}

TESTS = [
    ("data512", "random_many_ids"),
    ("data512", "random_one_id"),
    ("data512", "same_cycle_commit_and_promotion"),
    ("data512", "back_to_back_one_tag"),
    ("data512", "expiry_every_cycle"),
    ("data512", "check_failures"),
    ("data512", "check_failures_all_ones"),
    ("data512", "latency"),
    ("data512", "reset_in_traffic"),
    ("data512", "contained_and_flush"),
    ("data512", "posted_barrier"),
    ("data512", "issue_meets_pick"),
    ("data512", "one_id_one_beat_stream"),
    ("data512", "malformed_after_sop"),
    ("data512", "malformed_after_sop_all_ones"),
    ("data512", "expiry_before_first_completion"),
    ("data512", "free_fifo_refill"),
    ("data512", "cfg_writes"),
    ("data512", "cfg_writes_all_ones"),
    ("data512", "crs_retry"),
    ("data512", "barrier_passing"),
    ("data512", "held_read_beside_direct_stream"),
    ("data512", "release_meets_direct_commit"),
    ("data512", "releases_beside_commits_and_promotions"),
    ("data512", "tail_pick_link_then_reuse"),
    ("data512", "tail_pick_link_keeps_id_open"),
    ("data512", "stale_tail_pick_meets_link"),
    ("data512", "tail_pick_meets_issue"),
    ("data512", "ready_fifo_banks_stream"),
    ("data512", "cfg_write_beside_read_chain"),
    ("data512", "release_meets_own_promotion"),
    ("data512", "reused_tag_relaxed_completion"),
    ("data512", "cfg_write_ahead_of_head_read"),
    ("data512", "release_after_short_hold"),
    ("data512", "cfg_write_beside_release"),
    ("data512", "cfg_writes_back_to_back"),
    ("data512", "cfg_write_behind_held_read"),
    ("data512", "cfg_write_held_at_containment"),
    ("data512", "posted_after_arrival"),
    ("data512", "spill_beside_one_beat_read"),
    ("data512", "spill_with_buffer_nearly_full"),
    ("data512", "expiry_beside_one_beat_read"),
    ("data512", "spills_with_buffer_near_full"),
    ("data512", "spill_beside_read_with_buffer_nearly_full"),
    ("data512", "events_among_completion_stream"),
    ("data512", "spill_without_pair_beside_one_beat_read"),
    ("data512", "event_forced_without_gaps"),
    ("min256", "random_many_ids"),
    ("min256", "latency"),
    ("min256", "expiry_every_cycle"),
    ("min256", "malformed_after_sop"),
    ("min256", "crs_retry"),
    ("min256", "release_meets_direct_commit"),
    ("min256", "release_after_short_hold"),
    ("min256", "first_read_beside_second_row"),
    ("min256", "posted_after_arrival"),
    ("min256", "spill_beside_one_beat_read"),
    ("min256", "spill_with_buffer_nearly_full"),
    ("min256", "expiry_beside_one_beat_read"),
    ("min256", "spills_with_buffer_near_full"),
    ("min256", "spill_beside_read_with_buffer_nearly_full"),
    ("min256", "events_among_completion_stream"),
    ("min256", "spill_without_pair_beside_one_beat_read"),
    ("min256", "event_forced_without_gaps"),
]


def sources():
    files = []
    for file_list in ("rtl/tcl_asap7_models.f", "rtl/tcl_common.f", "rtl/reasm/tcl_reasm.f"):
        files += tcl_runner.read_file_list(file_list)
    return [ROOT / "rtl" / "tcl_pkg.sv", *files, HERE / "tcl_reasm_tb.sv"]


BENCH = tcl_runner.SharedBuilds("unit_reasm", "tcl_reasm_tb", "reasm_tests", sources(), BUILDS,
                                includes=[ROOT / "rtl", ROOT / "rtl" / "reasm"])


# Known issues, listed in the verification document
KNOWN = {}

CASES = [
    pytest.param(b, t, id=f"{b}-{t}",
                 marks=[pytest.mark.xfail(strict=True, reason=KNOWN[t])] if t in KNOWN else [])
    for b, t in TESTS
]


@pytest.mark.parametrize("build_name,testcase", CASES)
def test_reasm(build_name, testcase):
    BENCH.run(build_name, testcase, 1)
