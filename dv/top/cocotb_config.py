"""Configuration reads through the ECAM window."""

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.pcie.core.utils import PcieId

from env.device import PcieEndpointDevice
from env.testbench import ecam_address, port_buses

from .common import address_in, new_testbench, settle_and_check
from .write_helpers import set_crs_retry

OFFSETS = (0x00, 0x02, 0x10, 0x3E)


@cocotb.test()
async def cfg_read_offsets(dut):
    tb = await new_testbench(dut)
    for port in range(tb.build.ports):
        secondary, subordinate = port_buses(port)
        for bus in (secondary, secondary + 1, subordinate):
            for offset in OFFSETS:
                for size in (0, 1, 2):
                    tb.read(ecam_address(bus, 0, 1, offset), 1, size=size, arid=port)
        tb.read(ecam_address(secondary, 3, 5, 0x104), 1, size=2, arid=port)
        tb.read(ecam_address(secondary + 2, 31, 7, 0xFFC), 1, size=2, arid=port)
        tb.read(address_in(port, 0x40), 2, arid=port)
    await settle_and_check(tb)


@cocotb.test()
async def cfg_read_completer_id(dut):
    tb = await new_testbench(dut)
    device = tb.devices[0]
    secondary = port_buses(0)[0]

    def plan(request, serial):
        if serial % 3 == 0:
            return {"kind": "cfg_bus0"}
        if serial % 3 == 1:
            return {"kind": "ur"}
        return None

    device.fault_plan = plan
    original = device.completer_id
    device.completer_id = lambda request: PcieId(secondary, 0x1F, 0)
    for index in range(12):
        tb.read(ecam_address(secondary + (index & 1), 0, 0, 4 * index), 1, size=2, arid=1)
    await tb.wait_idle()
    device.completer_id = original
    await settle_and_check(tb)


@cocotb.test()
async def cfg_read_ur_crs(dut):
    tb = await new_testbench(dut, crs_visible=True)
    # Short re-issue delays keep the run short once CRS retry is built
    await set_crs_retry(tb, delay=2, limit=8, prescaler=16)
    device = tb.devices[0]
    secondary = port_buses(0)[0]
    cases = [("ur", 0x00, 2), ("ur", 0x3E, 1), ("crs", 0x00, 2), ("crs", 0x00, 1),
             ("crs", 0x01, 0), ("crs", 0x02, 1), ("crs", 0x10, 2), ("ca", 0x10, 2)]
    kinds = [kind for kind, _, _ in cases]
    device.fault_plan = lambda request, serial: {"kind": kinds[serial]} if serial < len(kinds) \
        else None
    for kind, offset, size in cases:
        tb.read(ecam_address(secondary, 0, 0, offset), 1, size=size, arid=2)
        await tb.wait_idle()
    await tb.configure(crs_visible=False)
    kinds += ["crs"]
    tb.read(ecam_address(secondary, 0, 0, 0), 1, size=2, arid=2)
    await tb.wait_idle()
    await tb.configure(crs_visible=True, error_all_ones=True)
    kinds += ["ca", "crs"]
    tb.read(ecam_address(secondary, 0, 0, 0x20), 1, size=2, arid=2)
    tb.read(ecam_address(secondary, 0, 0, 0x08), 1, size=2, arid=2)
    await tb.wait_idle()

    # A re-issue delay past the timeout: the read times out in its delay, is answered with
    # error beats and never re-issued, and the next read is served
    await tb.configure(timeout_ticks=3)
    await set_crs_retry(tb, delay=8, limit=8, ports=[0])
    sent = len(device.requests)
    device.fault_plan = lambda request, serial: {"kind": "crs"} if serial == sent else None
    tb.read(ecam_address(secondary, 0, 0, 0x0C), 1, size=2, arid=2)
    await tb.wait_idle()
    await ClockCycles(dut.clk, 10 * tb.model.ports[0].tick_period(tb.build))
    if len(device.requests) != sent + 1:
        tb.model.error(f"a configuration read that timed out in its CRS delay was sent "
                       f"{len(device.requests) - sent} times, once expected")
    tb.read(ecam_address(secondary, 0, 0, 0x2C), 1, size=2, arid=2)
    await settle_and_check(tb)


@cocotb.test()
async def cfg_endpoint(dut):
    """cocotbext-pcie MemoryEndpoint behind the adapter answers config and memory reads."""
    tb = await new_testbench(dut)
    base = address_in(0, 0, low=True)
    endpoint = PcieEndpointDevice(0, tb.links[0], base, bar_size=1 << 16, latency=60)
    endpoint.clock = tb.clock
    endpoint.fill(lambda size: bytes((index * 7 + 3) & 0xFF for index in range(size)))
    link = tb.links[0]
    link.listeners.remove(tb.devices[0])
    link.listeners.append(endpoint)
    link.source = endpoint
    tb.devices[0] = endpoint

    secondary = port_buses(0)[0]
    vendor = tb.read(ecam_address(secondary, 0, 0, 0), 1, size=2, arid=1)
    missing = tb.read(ecam_address(secondary, 1, 0, 0), 1, size=2, arid=1)
    below = tb.read(ecam_address(secondary + 1, 0, 0, 0), 1, size=2, arid=1)
    data = tb.read(base + 0x100, 4, arid=2)
    narrow = tb.read(base + 0x2003, 5, size=0, arid=3)
    await tb.wait_idle()

    # Independent of the model: the endpoint's own config space and memory
    result = vendor.data
    got = int.from_bytes(result.data[:4], "little")
    if got != 0x5678_1234 or result.resp != 0:
        tb.model.error(f"Vendor/Device ID read {got:#010x} resp {result.resp}")
    for event, what in ((missing, "device 1"), (below, "bus below the endpoint")):
        value = int.from_bytes(event.data.data[:4], "little")
        if value != 0xFFFF_FFFF or event.data.resp != 0:
            tb.model.error(f"UR read of {what}: {value:#x} resp {event.data.resp}")
    expect = bytes(endpoint.memory[0x100:0x100 + 4 * tb.build.beat_bytes])
    if bytes(data.data.data) != expect:
        tb.model.error("endpoint memory read differs from the endpoint's memory")
    if bytes(narrow.data.data) != bytes(endpoint.memory[0x2003:0x2008]):
        tb.model.error("endpoint narrow read differs from the endpoint's memory")
    await settle_and_check(tb)


CFG_TIMEOUT_TICKS = 3
CFG_TIMEOUT_ID = 0x5


@cocotb.test()
async def cfg_write_timeout(dut):
    """Configuration writes on port 0 whose completion the device never sends. Each times out
    and gets SLVERR on B (interface specification, section Configuration writes), and its tag
    is quarantined and then freed, so the port is idle with every register as predicted."""
    tb = await new_testbench(dut, timeout_ticks=CFG_TIMEOUT_TICKS, tick_prescaler=0)
    port = 0
    device = tb.devices[port]
    device.fault_plan = lambda request, serial: {"kind": "drop"}
    period = tb.model.ports[port].tick_period(tb.build)
    for index in range(3):
        register = 0x200 + 4 * index
        handle = tb.writer.write(ecam_address(port_buses(port)[0], 0, 0, register), 1,
                                 awid=CFG_TIMEOUT_ID, size=2)
        limit = (CFG_TIMEOUT_TICKS + 2) * period + 400
        for _ in range(limit // 16):
            if handle.done.is_set():
                break
            await ClockCycles(dut.clk, 16)
        if not handle.done.is_set():
            tb.model.error(f"write {index}: no B within {limit} cycles")
        elif handle.resp != 2:
            tb.model.error(f"write {index}: BRESP {handle.resp} after a timeout, SLVERR expected")
    await settle_and_check(tb)
