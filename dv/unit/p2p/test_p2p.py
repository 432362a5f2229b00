"""Builds the peer-to-peer router testbench with Verilator and runs its cocotb tests."""

from pathlib import Path

import pytest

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


# The default 512-bit build, and a 256-bit build where every 64-byte block takes two lines
BUILDS = {"default": 512, "narrow": 256}


@pytest.mark.parametrize("build", BUILDS)
def test_p2p(build):
    data_bits = BUILDS[build]
    tcl_runner.run(HERE / "p2p_tests.py", "tb_p2p", build, sources=SOURCES,
                   parameters={"Ports": 4, "DataBits": data_bits},
                   build_args=[f"-I{RTL}", "--build-jobs", "2"], seed=1,
                   plusargs=[f"+data_bits={data_bits}"])
