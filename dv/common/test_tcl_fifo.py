"""tcl_fifo against a queue model, with random backpressure and clears."""

import random

import cocotb
import pytest
from cocotb.triggers import RisingEdge

from common_tb import chance, run_bench, settle, start


async def drive(dut, cycles, push_percent, pop_percent, clear_percent, seed):
    depth = int(dut.Depth.value)
    width = int(dut.Width.value)
    fall_through = int(dut.FallThrough.value) != 0
    use_ram = int(dut.UseRam.value) != 0
    rng = random.Random(seed)
    queue = []
    pushes = 0
    pops = 0

    await start(dut)
    dut.clear_i.value = 0
    dut.push_valid_i.value = 0
    dut.pop_ready_i.value = 0

    push_valid = False
    push_data = 0
    for _ in range(cycles):
        # Inputs of this cycle; a valid push is held until taken
        if not push_valid and chance(rng, push_percent):
            push_valid = True
            push_data = rng.getrandbits(width)
        clear = chance(rng, clear_percent)
        pop_ready = chance(rng, pop_percent)
        dut.push_valid_i.value = int(push_valid)
        dut.push_data_i.value = push_data
        dut.pop_ready_i.value = int(pop_ready)
        dut.clear_i.value = int(clear)

        await settle()
        count = len(queue)
        assert int(dut.count_o.value) == count, "count"
        assert int(dut.full_o.value) == (count == depth), "full"
        assert int(dut.empty_o.value) == (count == 0), "empty"
        assert int(dut.push_ready_o.value) == (count < depth), "push ready"
        pop_valid = int(dut.pop_valid_o.value)
        if not use_ram:
            expected_valid = count > 0 or (fall_through and push_valid)
            assert pop_valid == expected_valid, "pop valid"
        elif pop_valid:
            assert count > 0, "pop valid while empty"
        pushed = push_valid and int(dut.push_ready_o.value)
        popped = pop_valid and pop_ready
        if popped:
            if count == 0:
                expected = push_data
            else:
                expected = queue[0]
            assert int(dut.pop_data_o.value) == expected, "pop data"

        # Model update at the edge
        await RisingEdge(dut.clk_i)
        if popped:
            pops += 1
            if count == 0:
                pushed = False
            else:
                queue.pop(0)
        if pushed:
            pushes += 1
            push_valid = False
            if not clear:
                queue.append(push_data)
        if clear:
            queue.clear()
    return pushes, pops


@cocotb.test()
async def fifo_random(dut):
    pushes, pops = await drive(dut, 3000, 60, 50, 1, 11)
    assert pushes > 500 and pops > 500


@cocotb.test()
async def fifo_stalls(dut):
    pushes, pops = await drive(dut, 2000, 90, 15, 0, 12)
    assert pushes > 200


@cocotb.test()
async def fifo_full_rate(dut):
    """Unthrottled push and pop run at one entry per cycle once started."""
    depth = int(dut.Depth.value)
    use_ram = int(dut.UseRam.value) != 0
    pushes, pops = await drive(dut, 400, 100, 100, 0, 13)
    # A flop FIFO needs two entries and a RAM FIFO four (three cycles from
    # push to pop) to take and give one entry per cycle.
    if depth >= (4 if use_ram else 2):
        assert pops >= 400 - 5, f"{pops} pops in 400 cycles"
    elif depth == 1:
        assert pops >= 400 // 2 - 2, f"{pops} pops in 400 cycles"


@cocotb.test()
async def fifo_wrap(dut):
    """Without clears, both pointers wrap at least twice, so the deep FIFO reads from its last
    word as well."""
    depth = int(dut.Depth.value)
    pushes, pops = await drive(dut, 2 * depth + 200, 95, 95, 0, 14)
    assert pops >= 2 * depth, f"{pops} pops, two wraps need {2 * depth}"


CONFIGS = {
    "flop_d4": dict(Width=16, Depth=4, FallThrough=0, UseRam=0),
    "flop_d1": dict(Width=8, Depth=1, FallThrough=0, UseRam=0),
    "flop_d5_fall_through": dict(Width=16, Depth=5, FallThrough=1, UseRam=0),
    "flop_d1_fall_through": dict(Width=16, Depth=1, FallThrough=1, UseRam=0),
    "ram_d64": dict(Width=96, Depth=64, FallThrough=0, UseRam=1),
    "ram_d3": dict(Width=20, Depth=3, FallThrough=0, UseRam=1),
    "ram_d1024_macro": dict(Width=40, Depth=1024, FallThrough=0, UseRam=1),
    "ram_d256_packed": dict(Width=24, Depth=256, FallThrough=0, UseRam=1),
    "ram_d16_prefetch_split": dict(Width=96, Depth=16, FallThrough=0, UseRam=1, Prefetch=1,
                                   FrontBits=12),
    "ram_d3_prefetch": dict(Width=20, Depth=3, FallThrough=0, UseRam=1, Prefetch=1),
}


@pytest.mark.parametrize("config", list(CONFIGS))
def test_tcl_fifo(config):
    run_bench(__file__, "tcl_fifo", f"fifo_{config}", CONFIGS[config], macros=True)
