"""Builds the ordering queue testbench with Verilator and runs its cocotb tests."""

from pathlib import Path

import tcl_runner

HERE = Path(__file__).resolve().parent
RTL = tcl_runner.REPO / "rtl"
PORT = RTL / "port"

SOURCES = [
    RTL / "tcl_pkg.sv",
    *tcl_runner.read_file_list("rtl/tcl_common.f"),
    *tcl_runner.read_file_list("rtl/tcl_asap7_models.f"),
    PORT / "tcl_order_queue.sv",
    PORT / "tcl_np_queue.sv",
    PORT / "tcl_ob_seq.sv",
    PORT / "tcl_tx_arb.sv",
    PORT / "tcl_fc_manager.sv",
    PORT / "tcl_ob_order.sv",
    HERE / "tb_order_pkg.sv",
    HERE / "tb_order.sv",
]


def test_order():
    tcl_runner.run(HERE / "order_tests.py", "tb_order", "default", sources=SOURCES,
                   build_args=[f"-I{RTL}", "--build-jobs", "2"], seed=1)
