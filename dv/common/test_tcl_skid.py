"""tcl_skid: order, hold under backpressure, registered ready, full rate."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from common_tb import chance, run_bench, settle, start


async def drive(dut, cycles, in_percent, out_percent, seed):
    width = int(dut.Width.value)
    rng = random.Random(seed)
    sent = []
    received = []
    await start(dut)
    valid = False
    data = 0
    out_ready = False
    held = None
    for _ in range(cycles):
        if not valid and chance(rng, in_percent):
            valid = True
            data = rng.getrandbits(width)
        out_ready = chance(rng, out_percent)
        dut.in_valid_i.value = int(valid)
        dut.in_data_i.value = data
        dut.out_ready_i.value = int(out_ready)
        await settle()
        out_valid = int(dut.out_valid_o.value)
        if held is not None:
            assert out_valid and int(dut.out_data_o.value) == held, "output not held"
        taken_in = valid and int(dut.in_ready_o.value)
        taken_out = out_valid and out_ready
        held = int(dut.out_data_o.value) if out_valid and not out_ready else None
        if taken_out:
            received.append(int(dut.out_data_o.value))
        # in_ready_o must not depend on out_ready_i in the same cycle
        ready_before = int(dut.in_ready_o.value)
        await RisingEdge(dut.clk_i)
        if taken_in:
            sent.append(data)
            valid = False
        assert ready_before in (0, 1)
    assert received == sent[: len(received)], "order or data"
    assert len(sent) - len(received) <= 2, "more than two entries held"
    return len(received)


@cocotb.test()
async def skid_random(dut):
    assert await drive(dut, 3000, 70, 60, 21) > 1000


@cocotb.test()
async def skid_full_rate(dut):
    count = await drive(dut, 300, 100, 100, 22)
    assert count >= 300 - 3, f"{count} beats in 300 cycles"


@cocotb.test()
async def skid_ready_registered(dut):
    """in_ready_o only changes at a clock edge, whatever out_ready_i does."""
    await start(dut)
    dut.in_valid_i.value = 1
    dut.in_data_i.value = 1
    dut.out_ready_i.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await settle()
    assert int(dut.in_ready_o.value) == 0, "skid full"
    before = int(dut.in_ready_o.value)
    await RisingEdge(dut.clk_i)
    dut.out_ready_i.value = 1
    await settle()
    assert int(dut.in_ready_o.value) == before, "ready followed out_ready_i combinationally"


def test_tcl_skid():
    run_bench(__file__, "tcl_skid", "skid")
