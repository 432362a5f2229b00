"""Builds the reassembly engine unit testbench with Verilator and runs its cocotb tests."""

import fcntl
import hashlib
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

import tcl_runner  # noqa: E402

BUILD_ARGS = tcl_runner.BUILD_ARGS + ["--build-jobs", "2"]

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
    ("data512", "malformed_after_sop"),
    ("data512", "malformed_after_sop_all_ones"),
    ("data512", "expiry_before_first_completion"),
    ("data512", "free_fifo_refill"),
    ("data512", "cfg_writes"),
    ("data512", "cfg_writes_all_ones"),
    ("data512", "crs_retry"),
    ("data512", "barrier_passing"),
    ("min256", "random_many_ids"),
    ("min256", "latency"),
    ("min256", "expiry_every_cycle"),
    ("min256", "malformed_after_sop"),
    ("min256", "crs_retry"),
]


def sources():
    files = []
    for file_list in ("rtl/tcl_asap7_models.f", "rtl/tcl_common.f", "rtl/reasm/tcl_reasm.f"):
        files += tcl_runner.read_file_list(file_list)
    return [ROOT / "rtl" / "tcl_pkg.sv", *files, HERE / "tcl_reasm_tb.sv"]


def build_dir(build):
    return ROOT / "build" / "unit_reasm" / build


def build(build_name):
    """Build once per source state. pytest-xdist workers share the build folder, so the
    build runs under a file lock and is skipped when its stamp matches."""
    folder = build_dir(build_name)
    folder.mkdir(parents=True, exist_ok=True)
    digest = hashlib.sha256()
    for source in sources() + [ROOT / "rtl" / "tcl_typedef.svh",
                               ROOT / "rtl" / "reasm" / "tcl_reasm_typedef.svh"]:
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
                includes=[ROOT / "rtl", ROOT / "rtl" / "reasm"],
                hdl_toplevel="tcl_reasm_tb",
                parameters=BUILDS[build_name],
                build_args=BUILD_ARGS,
                build_dir=folder,
                always=True,
                log_file=folder / "build.log",
            )
            stamp.write_text(digest.hexdigest())
    return runner


@pytest.mark.parametrize("build_name,testcase", TESTS, ids=[f"{b}-{t}" for b, t in TESTS])
def test_reasm(build_name, testcase):
    runner = build(build_name)
    results = runner.test(
        test_module="reasm_tests",
        hdl_toplevel="tcl_reasm_tb",
        testcase=testcase,
        seed=1,
        plusargs=tcl_runner.PLUSARGS + ["+verilator+seed+1"],
        hdl_toplevel_lang="verilog",
        build_dir=build_dir(build_name),
        test_dir=build_dir(build_name) / testcase,
        results_xml=str(build_dir(build_name) / testcase / "results.xml"),
        log_file=build_dir(build_name) / testcase / "sim.log",
    )
    tcl_runner.check_results(results)
