"""tcl_prefetch_buffer: order, hold, read start from flops, one pop per cycle."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from common_tb import chance, run_bench, settle, start


async def drive(dut, cycles, fill_percent, pop_percent, seed):
    """Words wait in a RAM model of one cycle read latency whose output is random otherwise."""
    width = int(dut.Width.value)
    rng = random.Random(seed)
    ram = []
    sent = []
    received = []
    returning = None
    pending = 0
    held = 0
    head = None
    await start(dut)
    for _ in range(cycles):
        if chance(rng, fill_percent):
            word = rng.getrandbits(width)
            ram.append(word)
            sent.append(word)
        pop = held > 0 and chance(rng, pop_percent)
        dut.available_i.value = int(bool(ram))
        dut.rdata_i.value = rng.getrandbits(width) if returning is None else returning
        dut.pop_i.value = int(pop)
        await settle()
        assert int(dut.valid_o.value) == int(held > 0), "valid_o"
        assert int(dut.buffered_o.value) == held + pending, "buffered_o"
        # The read starts from the words held and on their way, whatever the pop
        fetch = int(dut.fetch_o.value)
        assert fetch == int(bool(ram) and held + pending < 3), "fetch_o"
        data = int(dut.data_o.value)
        if head is not None:
            assert data == head, "head not held"
        await RisingEdge(dut.clk_i)
        if pop:
            received.append(data)
        head = data if held > 0 and not pop else None
        held = held - int(pop) + pending
        pending = fetch
        returning = ram.pop(0) if fetch else None
    assert received == sent[: len(received)], "order or data"
    return len(received)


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


def test_tcl_prefetch():
    run_bench(__file__, "tcl_prefetch", "prefetch")
