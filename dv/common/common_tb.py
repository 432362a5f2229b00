"""Clock, reset, sampling and build helpers shared by the common block testbenches."""

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import tcl_runner

CLOCK_NS = 2


async def start(dut, reset_cycles=3):
    """Start the clock and pulse rst_ni low, leaving the testbench just after an edge."""
    # Reset first, so that no edge samples the random initial reset value
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    await Timer(CLOCK_NS * reset_cycles, unit="ns")
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def settle():
    """Wait until the combinational outputs of this cycle are final."""
    await ReadOnly()


def chance(rng: random.Random, percent: int) -> bool:
    return rng.randrange(100) < percent


def run_bench(test_file, block, name, parameters=None, macros=False):
    """Build the testbench top tb_<block> beside test_file and run the cocotb tests in it.
    With macros set, the ASAP7 macro models are built in as well."""
    file_lists = ["rtl/tcl_common.f"] + (["rtl/tcl_asap7_models.f"] if macros else [])
    tcl_runner.run(
        test_file,
        toplevel=f"tb_{block}",
        name=name,
        file_lists=file_lists,
        sources=[Path(test_file).parent / f"tb_{block}.sv"],
        parameters=parameters,
    )
