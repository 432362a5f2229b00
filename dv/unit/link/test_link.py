"""Unit tests of the link-side port units: build with Verilator and run the cocotb modules."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

import tcl_runner

HERE = Path(__file__).resolve().parent
ROOT = tcl_runner.REPO
BUILD = Path(os.environ.get("TCL_UNIT_LINK_BUILD", tcl_runner.BUILD / "unit_link"))

PACKAGES = [ROOT / "rtl" / "tcl_pkg.sv", ROOT / "rtl" / "common" / "tcl_common_pkg.sv",
            HERE / "tb_link_pkg.sv"]
COMMON = [ROOT / "rtl" / "common" / "tcl_read_buffer.sv", ROOT / "rtl" / "common" / "tcl_fifo.sv", ROOT / "rtl" / "common" / "tcl_ram_1r1w.sv",
          ROOT / "rtl" / "common" / "tcl_regfile_macro.sv",
          ROOT / "rtl" / "common" / "tcl_sram_macro.sv"]
PORT = ROOT / "rtl" / "port"

SOURCES = PACKAGES + [
    PORT / "tcl_ob_read_cut.sv",
    ROOT / "rtl" / "common" / "tcl_skid.sv",
    PORT / "tcl_ob_read.sv",
    PORT / "tcl_fc_manager.sv",
    PORT / "tcl_order_queue.sv",
    PORT / "tcl_np_queue.sv",
    PORT / "tcl_tx_arb.sv",
    PORT / "tcl_rx_parser.sv",
] + COMMON + tcl_runner.read_file_list("rtl/tcl_asap7_models.f") + [
    HERE / "tb_ob_read.sv",
    HERE / "tb_fc_manager.sv",
    HERE / "tb_tx_path.sv",
    HERE / "tb_rx_parser.sv",
    HERE / "tb_link.sv",
] + tcl_runner.TB_SOURCES

MODULES = ["ob_read_tests", "fc_manager_tests", "tx_path_tests", "rx_parser_tests"]


def build():
    """One model holds every bench, so the Verilator runtime is compiled once for all modules."""
    runner = get_runner("verilator")
    args = tcl_runner.BUILD_ARGS + ["--build-jobs", "2"]
    digest = tcl_runner.fingerprint(SOURCES + sorted((ROOT / "rtl").rglob("*.svh")), args)
    tcl_runner.shared_build(BUILD, digest, lambda: runner.build(
        sources=SOURCES,
        includes=[ROOT / "rtl"],
        hdl_toplevel="tb_link",
        build_dir=BUILD,
        build_args=args,
        always=True,
        log_file=BUILD / "build.log",
    ))
    return runner


@pytest.mark.parametrize("module", MODULES)
def test_unit(module):
    runner = build()
    seed = tcl_runner.pick_seed(1)
    run_name = f"{module}-s{seed}"
    results = runner.test(
        hdl_toplevel="tb_link",
        hdl_toplevel_lang="verilog",
        test_module=module,
        build_dir=BUILD,
        test_dir=BUILD / run_name,
        results_xml=str(BUILD / run_name / "results.xml"),
        seed=seed,
        plusargs=tcl_runner.PLUSARGS + [f"+verilator+seed+{seed}"]
        + tcl_runner.coverage_plusargs("unit_link", run_name),
        extra_env={"PYTHONPATH": str(HERE)},
    )
    tcl_runner.check_results(results)
    tcl_runner.check_coverage("unit_link", run_name)
