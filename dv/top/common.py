"""Shared pieces of the top-level cocotb tests."""

import random

from cocotb.triggers import ClockCycles

from env.testbench import Testbench, port_low_window, port_window


def pause_pattern(seed, busy):
    """Endless pause pattern that stalls a channel a fraction `busy` of the cycles."""
    generator = random.Random(seed)
    while True:
        yield generator.random() < busy


def throttle(tb, r_stall=0.3, tx_ready=0.7):
    tb.host.read_if.r_channel.set_pause_generator(pause_pattern(tb.seed + 11, r_stall))
    for link in tb.links:
        link.tx_ready_prob = tx_ready


def unthrottle(tb):
    # Clearing the generator keeps its last value, which may be a pause
    tb.host.read_if.r_channel.clear_pause_generator()
    tb.host.read_if.r_channel.pause = False
    for link in tb.links:
        link.tx_ready_prob = 1.0


def address_in(port, offset, low=False):
    base = port_low_window(port)[0] if low else port_window(port)[0]
    return base + offset


async def settle_and_check(tb, limit=400000):
    await tb.wait_idle(limit=limit)
    await tb.check_idle_registers()
    tb.finish()


async def new_testbench(dut, **settings):
    tb = Testbench(dut)
    await tb.start(**settings)
    return tb


async def containment_testbench(dut, **settings):
    """A testbench whose model predicts containment whether or not it is built."""
    tb = Testbench(dut)
    tb.model.containment.built = True
    await tb.start(**settings)

    # Stop at once where the block is missing, because every later wait would run to its limit
    _, error = await tb.apb.read(0x3004)
    if error:
        raise AssertionError("the port error and containment block is not built "
                             "(PSLVERR at 0x3004)")
    return tb


async def run_cycles(tb, cycles):
    await ClockCycles(tb.dut.clk, cycles)


def target_line(tb, name, value, target):
    line = f"TARGET {name}: {value} ({target})"
    tb.log.info(line)
    return line
