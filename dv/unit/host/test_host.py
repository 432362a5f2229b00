"""Build the host front end testbench with Verilator and run its cocotb tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner

import tcl_runner

HERE = Path(__file__).resolve().parent
RTL = Path(os.environ.get("TCL_RTL_DIR", tcl_runner.REPO / "rtl"))
BUILD = Path(os.environ.get("TCL_BUILD_DIR", tcl_runner.BUILD / "unit_host"))

SOURCES = [
    "tcl_pkg.sv",
    "common/tcl_common_pkg.sv",
    "common/tcl_lzc.sv",
    "common/tcl_fifo.sv",
    "common/tcl_skid.sv",
    "common/tcl_rr_arb.sv",
    "host/tcl_ar_decode.sv",
    "host/tcl_id_target.sv",
    "host/tcl_local_responder.sv",
    "host/tcl_ar_queue.sv",
    "host/tcl_host_write.sv",
    "host/tcl_r_merge.sv",
    "host/tcl_host_frontend.sv",
    "regs/tcl_regs.sv",
]

TESTS = [
    "test_decode",
    "test_local_beats",
    "test_per_id_rule",
    "test_merge_round_robin",
    "test_merge_urgent",
    "test_random_traffic",
    "test_registers",
    "test_statistics",
    "test_write_decode",
    "test_write_routing",
    "test_write_b_order",
    "test_port_b_back_to_back",
    "test_write_cfg_then_mem",
    "test_error_counts",
    "test_read_side_buffer",
    "test_read_queue_full",
    "test_contained",
    "test_reset_mixed",
    "test_random_mixed",
    "test_held_ids",
    "test_read_queue_stress",
    "test_contained_while_offered",
    "test_contained_read_waits_past_release",
    "test_held_release_meets_read",
    "test_release_meets_reads_random",
    "test_read_queue_room_after_offer",
]

BUILDS = {
    "default": {"Ports": 4, "DataBits": 512, "Tags": 256, "IdBits": 8},
    "wide": {"Ports": 8, "DataBits": 256, "Tags": 1024, "IdBits": 12},
}

# The second seed runs in make regress only
SEEDS = [1, pytest.param(2, marks=pytest.mark.regress)]


@pytest.fixture(scope="module", params=list(BUILDS))
def simulator(request):
    """Build once per configuration and source state; pytest-xdist workers share the build."""
    name = request.param
    sources = [RTL / source for source in SOURCES] + [HERE / "tcl_host_tb.sv"]
    sources += tcl_runner.TB_SOURCES
    digest = tcl_runner.fingerprint(sources + [RTL / "tcl_typedef.svh"], BUILDS[name],
                                    tcl_runner.BUILD_ARGS)
    directory = BUILD / name
    sim = cocotb_runner.get_runner("verilator")
    tcl_runner.shared_build(directory, digest, lambda: sim.build(
        sources=sources,
        includes=[RTL],
        hdl_toplevel="tcl_host_tb",
        parameters=BUILDS[name],
        build_args=tcl_runner.BUILD_ARGS + ["--build-jobs", "2"],
        build_dir=directory,
        always=True,
        timescale=("1ns", "1ps"),
        log_file=directory / "build.log",
    ))
    return name, sim


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("test", TESTS)
def test_host_frontend(simulator, test, seed):
    name, sim = simulator
    # The second seed of each test stays one above the first under make regress
    seed = tcl_runner.pick_seed(1) + seed - 1
    run_dir = BUILD / name / f"{test}_{seed}"
    results = sim.test(
        hdl_toplevel="tcl_host_tb",
        hdl_toplevel_lang="verilog",
        test_module="test_host_frontend",
        testcase=test,
        seed=seed,
        plusargs=tcl_runner.PLUSARGS + [f"+verilator+seed+{seed}"]
        + tcl_runner.coverage_plusargs("unit_host", f"{name}-{test}-s{seed}"),
        extra_env={
            "TCL_SEED": str(seed),
            "TCL_TAGS": str(BUILDS[name]["Tags"]),
            "PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")]),
        },
        build_dir=BUILD / name,
        test_dir=run_dir,
        results_xml=str(run_dir / "results.xml"),
        log_file=run_dir / "sim.log",
    )
    tcl_runner.check_results(results)
    tcl_runner.check_coverage("unit_host", f"{name}-{test}-s{seed}")
