"""Builds the peer-to-peer router testbench with Verilator and runs its cocotb tests."""

from pathlib import Path

import tcl_runner

HERE = Path(__file__).resolve().parent
RTL = tcl_runner.REPO / "rtl"

SOURCES = [
    RTL / "tcl_pkg.sv",
    *tcl_runner.read_file_list("rtl/tcl_common.f"),
    *tcl_runner.read_file_list("rtl/tcl_asap7_models.f"),
    *tcl_runner.read_file_list("rtl/p2p/tcl_p2p.f"),
    HERE / "tb_p2p.sv",
]


def test_p2p():
    tcl_runner.run(HERE / "p2p_tests.py", "tb_p2p", "default", sources=SOURCES,
                   parameters={"Ports": 4, "DataBits": 512},
                   build_args=[f"-I{RTL}", "--build-jobs", "2"], seed=1)
