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


async def hold_reset(tb, cycles=5):
    """Assert rst_n under traffic with the scoreboard off, the links down and the devices'
    queued completions dropped, then clear the throttles and the model. rst_n stays low."""
    tb.scoreboard.enabled = False
    tb.dut.rst_n.value = 0
    for link in tb.links:
        link.take_down()
        link.reset_state()
    for device in tb.devices:
        device.streams.clear()
    await ClockCycles(tb.dut.clk, cycles)
    unthrottle(tb)
    tb.model.reset()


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


class ReceiveWatch:
    """Sop beats taken on one port's receive stream and the port's credit releases of one
    class, each with link_up_i and link_disable_o as the port had them in that cycle."""

    def __init__(self, tb, port, release="posted"):
        self.sig = tb.links[port].sig
        self.release = release
        self.sops = []
        self.stalls = []
        self.releases = []
        self.disable_rise = None
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        sig = self.sig
        up = int(sig["link_up"].value)
        disabled = int(sig["link_disable"].value)
        if disabled and self.disable_rise is None:
            self.disable_rise = cycle
        if int(sig["rx_valid"].value):
            if not int(sig["rx_ready"].value):
                self.stalls.append(cycle)
            elif int(sig["rx_sop"].value):
                self.sops.append((cycle, int(sig["rx_hdr"].value), up, disabled))
        if int(sig[f"fc_release_{self.release}_valid"].value):
            self.releases.append((cycle, int(sig[f"fc_release_{self.release}_hdr"].value), up))

    def reports(self, since, up):
        """Release reports from cycle since on with link_up_i at up"""
        return sum(1 for cycle, _, level in self.releases if cycle >= since and level == up)

    def stalls_since(self, since):
        """Cycles from since on in which a receive beat waited for rx_ready_o"""
        return [cycle for cycle in self.stalls if cycle >= since]

    def headers(self, since):
        """Header credits released from cycle since on"""
        return sum(hdr for cycle, hdr, _ in self.releases if cycle >= since)
