"""tcl_reset_sync timing, and tcl_lzc and tcl_popcount against Python."""

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from common_tb import run_bench

WIDTHS = [1, 5, 33, 64]
TRAILING_WIDTHS = [2, 5, 33, 64]


def leading_zeros(value, bits):
    for position in range(bits - 1, -1, -1):
        if value >> position & 1:
            return bits - 1 - position
    return 0


def trailing_zeros(value, bits):
    for position in range(bits):
        if value >> position & 1:
            return position
    return 0


def interesting_values(rng):
    yield 0
    yield (1 << 64) - 1
    for position in range(64):
        yield 1 << position
        yield ((1 << 64) - 1) << position & ((1 << 64) - 1)
    for _ in range(3000):
        value = rng.getrandbits(64)
        # Sparse values reach the deep zero counts
        for _ in range(rng.randrange(4)):
            value &= rng.getrandbits(64)
        yield value


async def clock_edge(dut):
    """One rising edge in the middle of a 2 ns cycle, then the output once it has settled."""
    await Timer(500, unit="ps")
    dut.clk_i.value = 1
    await ReadOnly()
    output = int(dut.rst_no.value)
    await Timer(1, unit="ns")
    dut.clk_i.value = 0
    await Timer(500, unit="ps")
    return output


async def fall(dut):
    """Drop rst_ni between edges and return the output 1 ps later."""
    dut.rst_ni.value = 0
    await Timer(1, unit="ps")
    await ReadOnly()
    output = int(dut.rst_no.value)
    await Timer(1, unit="ps")
    return output


@cocotb.test()
async def reset_sync(dut):
    """A fall of rst_ni clears the output at once, a rise takes Stages edges."""
    stages = int(dut.Stages.value)
    rng = random.Random(72)

    # Power-up with rst_ni low. The flops may see no fall, and then they keep
    # their random start value until the first clock edge clears them.
    dut.bits_i.value = 0
    dut.clk_i.value = 0
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    await ReadOnly()
    dut._log.info("output %s before the first clock edge", dut.rst_no.value)
    await Timer(1, unit="ns")
    for _ in range(3):
        assert await clock_edge(dut) == 0, "output high in reset after a clock edge"

    # A fall clears every state of the chain, the unreachable ones included
    for state in range(1 << stages):
        dut.rst_ni.value = 1
        for _ in range(stages):
            await clock_edge(dut)
        dut.u_reset_sync.sync_q.value = state
        await Timer(1, unit="ns")
        assert await fall(dut) == 0, f"fall from state {state:#x} waited for a clock"
        assert await clock_edge(dut) == 0, "output high in reset"

    # Each round asserts after a different number of release edges, so the
    # fall also meets every state the chain passes through
    for round_number in range(20):
        if round_number < 2 * (stages + 3):
            hold = round_number % (stages + 3)
        else:
            hold = rng.randrange(stages + 3)
        dut.rst_ni.value = 1
        for edges in range(1, hold + 1):
            released = await clock_edge(dut)
            assert released == (edges >= stages), \
                f"output {released} after {edges} release edges of {stages} stages"
        await Timer(rng.choice([300, 500, 700]), unit="ps")
        assert await fall(dut) == 0, f"fall after {hold} release edges waited for a clock"
        for _ in range(rng.randrange(1, 3)):
            assert await clock_edge(dut) == 0, "output high in reset"


@cocotb.test()
async def counts(dut):
    rng = random.Random(71)
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    for value in interesting_values(rng):
        dut.bits_i.value = value
        await Timer(1, unit="ns")
        for index, bits in enumerate(WIDTHS):
            part = value & ((1 << bits) - 1)
            popcount = int(getattr(dut, f"popcount_{bits}_o").value)
            assert popcount == bin(part).count("1"), f"popcount {bits} of {part:#x}"
            leading = int(getattr(dut, f"leading_{bits}_o").value)
            assert leading == leading_zeros(part, bits), f"leading {bits} of {part:#x}"
            empty = int(dut.empty_o.value) >> index & 1
            assert empty == (part == 0), f"empty {bits} of {part:#x}"
        for index, bits in enumerate(TRAILING_WIDTHS):
            part = value & ((1 << bits) - 1)
            trailing = int(getattr(dut, f"trailing_{bits}_o").value)
            assert trailing == trailing_zeros(part, bits), f"trailing {bits} of {part:#x}"
            empty = int(dut.empty_o.value) >> (4 + index) & 1
            assert empty == (part == 0), f"trailing empty {bits} of {part:#x}"


@pytest.mark.parametrize("stages", [2, 3])
def test_tcl_misc(stages):
    run_bench(__file__, "tcl_misc", f"misc_stages{stages}", dict(Stages=stages))
