"""Builds the ordering queue testbench with Verilator and runs its cocotb tests."""

from pathlib import Path

import pytest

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
    HERE / "tb_order.sv",
]

# The default 512-bit build and the 256-bit build, whose completion queues hold 256 lines
BUILDS = {"default": 512, "narrow": 256}


@pytest.mark.parametrize("build", BUILDS)
def test_order(build):
    data_bits = BUILDS[build]
    tcl_runner.run(HERE / "order_tests.py", "tb_order", build, sources=SOURCES,
                   parameters={"DataBits": data_bits},
                   build_args=[f"-I{RTL}", "--build-jobs", "2"], seed=1,
                   plusargs=[f"+data_bits={data_bits}"])
