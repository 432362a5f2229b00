"""tcl_ram_sp and tcl_ram_1r1w against a dictionary model, for every implementation."""

import random

import cocotb
import pytest
from cocotb.triggers import RisingEdge

from common_tb import chance, run_bench, settle, start

RDW_OLD, RDW_NEW, RDW_UNDEFINED = 0, 1, 2


def pick_address(rng, words, written):
    """Mostly addresses already written, some fresh ones and both ends."""
    roll = rng.randrange(10)
    if written and roll < 6:
        return rng.choice(list(written))
    if roll == 6:
        return rng.choice([0, words - 1])
    return rng.randrange(words)


@cocotb.test()
async def ram_random(dut):
    words = int(dut.Words.value)
    bits = int(dut.Bits.value)
    dual = int(dut.DualPort.value) != 0
    rdw = int(dut.ReadDuringWrite.value)
    rng = random.Random(31)
    memory = {}
    await start(dut)
    dut.en_i.value = 0
    dut.we_i.value = 0
    dut.re_i.value = 0

    previous = None
    checked = 0
    collisions = 0
    for cycle in range(4000):
        expected = None
        if dual:
            write = chance(rng, 50)
            read = chance(rng, 60)
            waddr = pick_address(rng, words, memory)
            raddr = waddr if write and chance(rng, 20) else pick_address(rng, words, memory)
            wdata = rng.getrandbits(bits)
            dut.we_i.value = int(write)
            dut.waddr_i.value = waddr
            dut.wdata_i.value = wdata
            dut.re_i.value = int(read)
            dut.raddr_i.value = raddr
            collision = read and write and raddr == waddr
            collisions += collision
            if read and collision and rdw == RDW_NEW:
                expected = wdata
            elif read and not (collision and rdw == RDW_UNDEFINED) and raddr in memory:
                expected = memory[raddr]
            if write:
                memory[waddr] = wdata
        else:
            enable = chance(rng, 70)
            write = chance(rng, 45)
            addr = pick_address(rng, words, memory)
            wdata = rng.getrandbits(bits)
            dut.en_i.value = int(enable)
            dut.we_i.value = int(write)
            dut.waddr_i.value = addr
            dut.wdata_i.value = wdata
            if enable and write:
                memory[addr] = wdata
            elif enable and addr in memory:
                expected = memory[addr]

        # Read data of the previous cycle's read
        await settle()
        if previous is not None:
            assert int(dut.rdata_o.value) == previous, f"cycle {cycle}: read data"
            checked += 1
        previous = expected
        await RisingEdge(dut.clk_i)
    assert checked > 500, f"only {checked} reads checked"
    if dual:
        assert collisions > 50


@cocotb.test()
async def ram_output_not_held(dut):
    """Read data is poisoned outside the cycle after a read, as from a macro."""
    bits = int(dut.Bits.value)
    dual = int(dut.DualPort.value) != 0
    await start(dut)
    enable = dut.re_i if dual else dut.en_i
    dut.en_i.value = 0
    dut.re_i.value = 0
    dut.we_i.value = 1 if dual else 0
    dut.waddr_i.value = 0
    dut.raddr_i.value = 0
    dut.wdata_i.value = 0x5A5A5A5A5A5A5A5A & ((1 << bits) - 1)
    if not dual:
        dut.en_i.value = 1
        dut.we_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.we_i.value = 0
    same = 0
    for _ in range(16):
        await RisingEdge(dut.clk_i)
        enable.value = 1
        await RisingEdge(dut.clk_i)
        enable.value = 0
        await settle()
        value = int(dut.rdata_o.value)
        await RisingEdge(dut.clk_i)
        await settle()
        same += int(dut.rdata_o.value) == value
    assert same < 4, f"read data held in {same} of 16 idle cycles"


@cocotb.test()
async def ram_read_after_write(dut):
    """Words read one and two cycles after their write, while the next write goes to a
    neighbouring address, which shares a register file row where words are packed."""
    words = int(dut.Words.value)
    bits = int(dut.Bits.value)
    dual = int(dut.DualPort.value) != 0
    rng = random.Random(37)
    memory = {}
    recent = []
    await start(dut)
    dut.en_i.value = 0
    dut.we_i.value = 0
    dut.re_i.value = 0

    previous = None
    checked = 0
    for cycle in range(2000):
        expected = None
        if dual:
            waddr = rng.randrange(words)
            if recent and chance(rng, 60):
                waddr = recent[-1] ^ 1 if recent[-1] ^ 1 < words else recent[-1] - 1
            raddr = rng.choice(recent) if recent else waddr
            read = bool(recent) and raddr != waddr
            wdata = rng.getrandbits(bits)
            dut.we_i.value = 1
            dut.waddr_i.value = waddr
            dut.wdata_i.value = wdata
            dut.re_i.value = int(read)
            dut.raddr_i.value = raddr
            if read:
                expected = memory[raddr]
            memory[waddr] = wdata
            recent = (recent + [waddr])[-2:]
        else:
            # One port: a write, then a read of it in the next cycle
            write = cycle % 2 == 0
            addr = rng.randrange(words) if write else recent[-1]
            wdata = rng.getrandbits(bits)
            dut.en_i.value = 1
            dut.we_i.value = int(write)
            dut.waddr_i.value = addr
            dut.wdata_i.value = wdata
            if write:
                memory[addr] = wdata
                recent = [addr]
            else:
                expected = memory[addr]

        await settle()
        if previous is not None:
            assert int(dut.rdata_o.value) == previous, f"cycle {cycle}: read data"
            checked += 1
        previous = expected
        await RisingEdge(dut.clk_i)
    assert checked > 900, f"only {checked} reads checked"


RAM_FLOPS, RAM_MACRO, RAM_SRAM_PAIR = 1, 2, 3

CONFIGS = {
    "sp_flops_100x24": dict(Words=100, Bits=24, DualPort=0, Impl=0),
    "sp_256x512": dict(Words=256, Bits=512, DualPort=0, Impl=0),
    "sp_600x40": dict(Words=600, Bits=40, DualPort=0, Impl=0),
    "sp_macro_64x20": dict(Words=64, Bits=20, DualPort=0, Impl=RAM_MACRO),
    "1r1w_flops_old": dict(
        Words=48, Bits=32, DualPort=1, ReadDuringWrite=RDW_OLD, Impl=RAM_FLOPS
    ),
    "1r1w_flops_new": dict(
        Words=48, Bits=32, DualPort=1, ReadDuringWrite=RDW_NEW, Impl=RAM_FLOPS
    ),
    "1r1w_regfile_old": dict(Words=1000, Bits=10, DualPort=1, ReadDuringWrite=RDW_OLD, Impl=0),
    "1r1w_regfile_new": dict(Words=300, Bits=40, DualPort=1, ReadDuringWrite=RDW_NEW, Impl=0),
    "1r1w_regfile_undefined": dict(
        Words=200, Bits=70, DualPort=1, ReadDuringWrite=RDW_UNDEFINED, Impl=RAM_MACRO
    ),
    "1r1w_regfile_undefined_packed": dict(
        Words=256, Bits=24, DualPort=1, ReadDuringWrite=RDW_UNDEFINED, Impl=0
    ),
    "1r1w_regfile_new_packed": dict(
        Words=64, Bits=16, DualPort=1, ReadDuringWrite=RDW_NEW, Impl=RAM_MACRO
    ),
    "1r1w_pair_old": dict(
        Words=300, Bits=48, DualPort=1, ReadDuringWrite=RDW_OLD, Impl=RAM_SRAM_PAIR
    ),
    "1r1w_pair_new": dict(
        Words=256, Bits=64, DualPort=1, ReadDuringWrite=RDW_NEW, Impl=RAM_SRAM_PAIR
    ),
}


@pytest.mark.parametrize("config", list(CONFIGS))
def test_tcl_ram(config):
    run_bench(__file__, "tcl_ram", f"ram_{config}", CONFIGS[config], macros=True)
