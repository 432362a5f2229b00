"""Register reset values, access rules, strobes, counters and gauges."""

import cocotb
from cocotb.triggers import ClockCycles

from env.device import ErrorInjector
from env.testbench import Testbench
from model.errors import (CONTAIN_CTRL, CONTAIN_FATAL_MSG, CONTAIN_NONFATAL_MSG,
                          CONTAIN_STATE_IRQ, CREDIT_STALL, ERR_COUNT_BASE, ERR_FIRST,
                          ERR_FIRST_VALID, ERR_IRQ_ENABLE, ERR_MASK, ERR_SEVERITY0,
                          ERR_SEVERITY1, ERR_STATUS, KIND, KIND_COUNT, KIND_MASK,
                          error_register)
from model.registers import (COUNTERS, CTRL, GLOBAL_DECODE_ERRORS, ORDER_WEIGHT, PEER_BASE,
                             PEER_WEIGHT, PORT_BASE, PORT_STRIDE, STATISTICS, counter_register,
                             port_register, statistic_register)

from .common import address_in, containment_testbench, settle_and_check
from .contain_common import check_error_block, wait_for

UNMAPPED_GLOBAL = (0x002, 0x01C, 0x024, 0x03C, 0x064, 0x100, 0xFFC)
UNMAPPED_PORT = (0x3C, 0x4C, 0x54, 0x64, 0x7C, 0xB4, 0xBC, 0xF8, 0xFC, 0x21, 0x52, 0xC2)
UNMAPPED_PEER = (0x02, 0x40, 0x44, 0x100, 0xFFC)
UNMAPPED_ERROR = (0x28, 0x2C, 0x44, 0x7C, 0x80 + 4 * KIND_COUNT, 0xFC, 0x31)

# Error block fields that a write may set without starting containment or a record
ERROR_RW = (ERR_MASK, ERR_SEVERITY0, ERR_SEVERITY1, ERR_IRQ_ENABLE, CREDIT_STALL)
CONTAIN_RW = CONTAIN_FATAL_MSG | CONTAIN_NONFATAL_MSG | CONTAIN_STATE_IRQ


@cocotb.test()
async def registers(dut):
    tb = Testbench(dut)
    await tb.reset()
    regs = tb.model.registers
    rng = tb.random

    # Reset values, before any link is up
    for address in (regs.all_addresses() + regs.statistic_addresses() + regs.peer_addresses()
                    + regs.error_addresses()):
        await tb.read_register(address, idle=True)

    # Addresses without a register
    ports = tb.build.ports
    unmapped = list(UNMAPPED_GLOBAL)
    for port in (0, ports - 1):
        unmapped += [port_register(port, offset) for offset in UNMAPPED_PORT]
        unmapped += [error_register(port, offset) for offset in UNMAPPED_ERROR]
    unmapped += [PORT_BASE + PORT_STRIDE * ports, PORT_BASE + PORT_STRIDE * 8 + 0x20, 0x8000]
    unmapped += [error_register(ports, 0), error_register(8, ERR_MASK)]
    unmapped += [PEER_BASE + offset for offset in UNMAPPED_PEER]
    if ports < 8:
        unmapped += [PEER_BASE + 4 * ports, PEER_BASE + PEER_WEIGHT + 4 * ports]

    # Every word of each block that the register map leaves empty
    bases = [0, PEER_BASE] + [port_register(port, 0) for port in (0, ports - 1)] \
        + [error_register(port, 0) for port in (0, ports - 1)]
    for base in bases:
        unmapped += [base + offset for offset in range(0, 0x100, 4)
                     if regs.locate(base + offset) is None and base + offset not in unmapped]
    for address in unmapped:
        await tb.write_register(address, 0xFFFF_FFFF)
        await tb.read_register(address)
        await tb.write_register(address, 0)
        await tb.read_register(address)

    # Nothing above may have changed a register
    for address in (regs.all_addresses() + regs.statistic_addresses() + regs.peer_addresses()
                    + regs.error_addresses()):
        await tb.read_register(address, idle=True)

    # Every writable register with random data, full and partial strobes
    writable = [address for address in regs.all_addresses() + regs.peer_addresses()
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

    # Error blocks: read and write fields, W1C bits with nothing to clear, counters and the
    # message enables of CONTAIN_CTRL, whose trigger and release bits are left alone here
    for port in range(ports):
        for strobe in (0xF, 0x5, 0x2):
            for offset in ERROR_RW:
                await tb.write_register(error_register(port, offset), rng.getrandbits(32),
                                        strobe)
            await tb.write_register(error_register(port, CONTAIN_CTRL),
                                    rng.getrandbits(32) & CONTAIN_RW, strobe)
            for offset in ERROR_RW + (CONTAIN_CTRL,):
                await tb.read_register(error_register(port, offset))
        await tb.write_register(error_register(port, ERR_STATUS), 0xFFFF_FFFF)
        await tb.write_register(error_register(port, ERR_FIRST), 0xFFFF_FFFF)
        for code in range(KIND_COUNT):
            await tb.write_register(error_register(port, ERR_COUNT_BASE + 4 * code),
                                    rng.getrandbits(32), rng.choice((0xF, 0x0)))
    for address in regs.error_addresses():
        await tb.read_register(address)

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
    # W1C: an unexpected completion sets its status bit and the log, a write of 0 keeps them
    # and a write of 1 clears them, while KIND and the header stay
    port = ports - 1
    ErrorInjector(tb.links[port], regs.ports[port].requester_id).stray_completion()
    await ClockCycles(dut.clk, 40)
    await check_error_block(tb, [port])
    unexpected = 1 << KIND["UNEXPECTED_CPL"].code
    await tb.write_register(error_register(port, ERR_STATUS), KIND_MASK & ~unexpected)
    await tb.write_register(error_register(port, ERR_FIRST), 0)
    await check_error_block(tb, [port])
    await tb.write_register(error_register(port, ERR_STATUS), unexpected)
    await tb.write_register(error_register(port, ERR_FIRST), ERR_FIRST_VALID)
    await check_error_block(tb, [port])

    await ClockCycles(dut.clk, 4)
    await settle_and_check(tb)


# Global block holes past the MSI window, at the offsets of DMA_CTRL to MSI_LIMIT_HI plus 0x40
# and 0x80
GLOBAL_FOLDS = list(range(0x080, 0x0A4, 4)) + list(range(0x0C0, 0x0E4, 4))

# Words of the map swept for holes: the four blocks whole, and a sample of the space above
SWEPT = list(range(0x0000, 0x4000, 4)) + list(range(0x4000, 0x10000, 0x104))

DEVICE_WRITE = 0x8000


async def _device_write_lands(tb, index):
    """A device MWr in the DMA window reaches host memory."""
    data = bytes((index * 29 + byte) & 0xFF for byte in range(64))
    address = DEVICE_WRITE + 0x40 * index
    ErrorInjector(tb.links[0], tb.model.ports[0].requester_id).memory_write(
        address, data, requester_id=tb.devices[0].bus << 8)
    await wait_for(tb, lambda: tb.memory.read(address, len(data)) == data, 2000,
                   f"device write to {address:#x} in host memory")


@cocotb.test()
async def register_holes(dut):
    """Accesses to words that hold no register complete with PSLVERR, read zero and change
    nothing, above all the global words past the MSI window. Then every hole of the swept map
    is written with ones and read, and every register must still read as the model has it."""
    tb = await containment_testbench(dut)
    regs = tb.model.registers
    await _device_write_lands(tb, 0)
    errors_before = len(tb.model.errors)

    # Global words past the MSI window
    for address in GLOBAL_FOLDS:
        await tb.read_register(address)
    await tb.write_register(0x080, 0)
    await tb.write_register(0x08C, 0)
    for address in GLOBAL_FOLDS:
        await tb.read_register(address)
    for address in [address for address in regs.all_addresses() if address < PORT_BASE]:
        await tb.read_register(address)
    await _device_write_lands(tb, 1)
    if len(tb.model.errors) > errors_before:
        raise AssertionError(f"{len(tb.model.errors) - errors_before} mismatches on the global "
                             f"words past the MSI window, first: "
                             f"{tb.model.errors[errors_before]}")

    # Every hole of the map, then every register
    holes = [address for address in SWEPT if regs.locate(address) is None]
    for address in holes:
        await tb.write_register(address, 0xFFFF_FFFF)
        await tb.read_register(address)
    tb.log.info(f"{len(holes)} holes written and read")
    for address in (regs.all_addresses() + regs.statistic_addresses() + regs.peer_addresses()
                    + regs.error_addresses()):
        await tb.read_register(address, idle=True)
    await _device_write_lands(tb, 2)
    await settle_and_check(tb)
