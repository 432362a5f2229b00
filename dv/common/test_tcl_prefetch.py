"""tcl_prefetch_buffer: order, hold, read start from flops, one pop per cycle, clear."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from common_tb import chance, run_bench, settle, start


async def drive(dut, cycles, fill_percent, pop_percent, seed, clear_percent=0):
    """Words wait in a RAM model of one cycle read latency whose output is random otherwise.
    A clear empties the RAM model with the buffer, as the FIFO around it does."""
    width = int(dut.Width.value)
    rng = random.Random(seed)
    ram = []
    held = []
    received = 0
    returning = None
    pending = 0
    await start(dut)
    dut.clear_i.value = 0
    for _ in range(cycles):
        if chance(rng, fill_percent):
            ram.append(rng.getrandbits(width))
        pop = bool(held) and chance(rng, pop_percent)
        clear = clear_percent > 0 and chance(rng, clear_percent)
        dut.available_i.value = int(bool(ram))
        dut.rdata_i.value = rng.getrandbits(width) if returning is None else returning
        dut.pop_i.value = int(pop)
        dut.clear_i.value = int(clear)
        await settle()
        assert int(dut.valid_o.value) == int(bool(held)), "valid_o"
        assert int(dut.buffered_o.value) == len(held) + pending, "buffered_o"
        # The read starts from the words held and on their way, whatever the pop
        fetch = int(dut.fetch_o.value)
        assert fetch == int(bool(ram) and len(held) + pending < 3), "fetch_o"
        if held:
            assert int(dut.data_o.value) == held[0], "head word"
        await RisingEdge(dut.clk_i)
        if pop:
            held.pop(0)
            received += 1
        if pending:
            held.append(returning)
        pending = fetch
        returning = ram.pop(0) if fetch else None
        if clear:
            ram.clear()
            held.clear()
            pending = 0
            returning = None
    return received


@cocotb.test()
async def prefetch_random(dut):
    assert await drive(dut, 3000, 50, 60, 31) > 1000


@cocotb.test()
async def prefetch_bursts(dut):
    assert await drive(dut, 3000, 90, 30, 32) > 800


@cocotb.test()
async def prefetch_full_rate(dut):
    count = await drive(dut, 300, 100, 100, 33)
    assert count >= 300 - 4, f"{count} words in 300 cycles"


@cocotb.test()
async def prefetch_clear(dut):
    """Clears at random drop the held words and the read on its way."""
    assert await drive(dut, 3000, 70, 50, 34, clear_percent=3) > 800


def test_tcl_prefetch():
    run_bench(__file__, "tcl_prefetch", "prefetch")


def test_tcl_prefetch_split():
    """Only the upper 5 bits shift toward the head, and the rest is read from the body
    registers used in turn."""
    run_bench(__file__, "tcl_prefetch", "prefetch_split", {"Width": 24, "FrontBits": 5})
