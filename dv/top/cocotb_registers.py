"""Register reset values, access rules, strobes, counters and gauges."""

import cocotb
from cocotb.triggers import ClockCycles

from env.testbench import Testbench
from model.registers import (COUNTERS, CTRL, GLOBAL_DECODE_ERRORS, ORDER_WEIGHT, PORT_BASE,
                             PORT_STRIDE, STATISTICS, counter_register, port_register,
                             statistic_register)

from .common import address_in, settle_and_check

UNMAPPED_GLOBAL = (0x002, 0x01C, 0x024, 0x100, 0xFFC)
UNMAPPED_PORT = (0x3C, 0x4C, 0x54, 0x7C, 0xB4, 0xBC, 0xF8, 0xFC, 0x21, 0x52, 0xC2)


@cocotb.test()
async def registers(dut):
    tb = Testbench(dut)
    await tb.reset()
    regs = tb.model.registers
    rng = tb.random

    # Reset values, before any link is up
    for address in regs.all_addresses() + regs.statistic_addresses():
        await tb.read_register(address, idle=True)

    # Addresses without a register
    ports = tb.build.ports
    unmapped = list(UNMAPPED_GLOBAL)
    for port in (0, ports - 1):
        unmapped += [port_register(port, offset) for offset in UNMAPPED_PORT]
    unmapped += [PORT_BASE + PORT_STRIDE * ports, PORT_BASE + PORT_STRIDE * 8 + 0x20, 0x8000]
    for address in unmapped:
        await tb.write_register(address, 0xFFFF_FFFF)
        await tb.read_register(address)

    # Every writable register with random data, full and partial strobes
    writable = [address for address in regs.all_addresses()
                if address not in regs.gauge_addresses()]
    for strobe in (0xF, 0x1, 0x6, 0x8, 0xA):
        for address in writable:
            if address == GLOBAL_DECODE_ERRORS or (address - PORT_BASE) % PORT_STRIDE >= 0x80:
                continue
            await tb.write_register(address, rng.getrandbits(32), strobe)
        for address in writable:
            await tb.read_register(address, idle=True)

    # Traffic counters clear on any write, whatever the data and strobes
    for address in regs.statistic_addresses():
        await tb.write_register(address, rng.getrandbits(32), rng.choice((0xF, 0x0, 0x2)))
        await tb.read_register(address, idle=True)

    # Field clamps
    for port in range(ports):
        await tb.write_register(port_register(port, CTRL), (7 << 8) | (7 << 12))
        await tb.read_register(port_register(port, CTRL))
        await tb.write_register(port_register(port, CTRL), (6 << 8) | (3 << 12))
        await tb.read_register(port_register(port, CTRL))

    # Counters: count, saturate nothing here, clear on any write
    await tb.reset()
    await tb.configure(timeout_ticks=4)
    await tb.link_up()
    tb.devices[0].fault_plan = lambda request, serial: {"kind": "ur"} if serial == 0 else None
    tb.read(0x40, 2, arid=1)
    tb.read(address_in(0, 0x100), 1, arid=2)
    tb.read(address_in(0, 0x200), 1, arid=2)
    await tb.wait_idle()
    await tb.read_register(GLOBAL_DECODE_ERRORS)
    await tb.read_register(counter_register(0, "ur"))
    await tb.write_register(GLOBAL_DECODE_ERRORS, 0x1234, 0x0)
    await tb.write_register(counter_register(0, "ur"), 0)
    for name in COUNTERS:
        await tb.read_register(counter_register(0, name))
    await tb.read_register(GLOBAL_DECODE_ERRORS)

    # Traffic counters under real traffic: reads, a memory write and a configuration read on
    # port 0, then the egress weights at non-reset values
    await tb.write_register(port_register(0, ORDER_WEIGHT), 0x0302)
    await tb.read_register(port_register(0, ORDER_WEIGHT))
    tb.read(address_in(0, 0x1000), 4, arid=3)
    tb.read(address_in(0, 0x2040), 1, arid=4)
    tb.writer.write(address_in(0, 0x3000), 2, awid=5)
    tb.writer.write(address_in(0, 0x4000), 1, awid=6)
    await tb.writer.wait()
    await tb.wait_idle()
    predicted = regs.statistics[0]
    assert predicted["tx_nonposted_tlps"] >= 3 and predicted["rx_completion_tlps"] >= 3, \
        f"too little read traffic for the counter check: {dict(predicted)}"
    assert predicted["tx_posted_tlps"] >= 2 and predicted["tx_posted_bytes"] > 0, \
        f"too little write traffic for the counter check: {dict(predicted)}"
    assert predicted["write_bursts"] == 2 and predicted["write_responses"] == 2, \
        f"write bursts not predicted: {dict(predicted)}"
    for port in range(ports):
        for name in STATISTICS:
            await tb.read_register(statistic_register(port, name))
    for name in STATISTICS:
        await tb.write_register(statistic_register(0, name), 0)
        await tb.read_register(statistic_register(0, name))
    await ClockCycles(dut.clk, 4)
    await settle_and_check(tb)
