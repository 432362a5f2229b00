"""Builds the peer-to-peer router testbench with Verilator and runs its cocotb tests."""

import shutil
import subprocess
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


# Peer read table size guard: a 32-tag build has a 64-cycle wheel tick, so 64 entries is the
# most the hand can visit in one tick
GUARD_TOP = "tb_p2p_reads_guard"
GUARD_MESSAGE = "more entries than the hand visits in one wheel tick"
GUARD_SOURCES = [
    RTL / "tcl_pkg.sv",
    *tcl_runner.read_file_list("rtl/tcl_common.f"),
    RTL / "p2p" / "tcl_p2p_reads.sv",
    HERE / "tb_p2p_reads_guard.sv",
]


def _elaborate(tool, entries):
    if tool == "verilator":
        command = ["verilator", "--lint-only", "-Wno-PINMISSING", f"-I{RTL}",
                   *map(str, GUARD_SOURCES), "--top-module", GUARD_TOP, f"-GEntries={entries}"]
    else:
        command = ["slang", "-q", "-Wno-unconnected-input-port", f"-I{RTL}",
                   *map(str, GUARD_SOURCES), "--top", GUARD_TOP, "-G", f"Entries={entries}"]
    if shutil.which(command[0]) is None:
        raise AssertionError(f"{command[0]} is not installed")
    result = subprocess.run(command, cwd=tcl_runner.REPO, capture_output=True, text=True,
                            timeout=120)
    return result.returncode, result.stdout + result.stderr


@pytest.mark.parametrize("tool", ["verilator", "slang"])
def test_read_table_guard(tool):
    status, output = _elaborate(tool, 64)
    assert status == 0, f"{tool} refused 64 entries in a 32-tag build:\n{output}"
    status, output = _elaborate(tool, 65)
    assert status != 0, f"{tool} accepted 65 entries in a 32-tag build"
    assert GUARD_MESSAGE in output, f"{tool} refused 65 entries for another reason:\n{output}"
