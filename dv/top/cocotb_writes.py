"""Host write tests: burst shapes, strobes, MPS cuts, configuration writes, B order and CRS."""

import cocotb
from cocotb.triggers import ClockCycles

from env.testbench import ecam_address, port_buses
from model.frontend import BURST_FIXED, BURST_INCR, BURST_WRAP

from .common import address_in, new_testbench, throttle, unthrottle
from .write_helpers import (every_nth_byte, fault_plan, random_strobes, set_crs_retry, set_mps,
                            settle_writes_and_check, throttle_writes, unthrottle_writes,
                            wait_b, writes_done)

LINK_SHARE = 31.5 / 34.1


@cocotb.test()
async def write_bursts(dut):
    tb = await new_testbench(dut)
    writer = tb.writer
    ports = tb.build.ports
    largest = tb.build.beat_bytes.bit_length() - 1
    page = 0
    awid = 0

    def next_page():
        nonlocal page
        page += 1
        return 0x1000 * page

    # INCR of every size and length, aligned and unaligned, both windows
    for size in range(largest + 1):
        for beats in (1, 2, 3, 4, 8, 16, 64, 256):
            if beats << size > 4096:
                continue
            for start in (0, 0x13 % (1 << size) if size else 0):
                port = awid % ports
                writer.write(address_in(port, next_page() + start, low=awid % 3 == 0), beats,
                             awid=awid % 16, size=size)
                awid += 1
    for start, beats in ((0xFC0, 1), (0xF80, 2), (0x7C3, 9), (0x001, 4), (0x13F, 3)):
        writer.write(address_in(awid % ports, next_page() + start), beats, awid=awid % 16)
        awid += 1

    # WRAP in one run and in two, narrow and full
    for start, beats, size in ((0x0C0, 4, largest), (0x100, 4, largest), (0x240, 8, largest),
                               (0x380, 16, largest), (0x404, 2, 2), (0x508, 4, 3),
                               (0x60C, 16, 2), (0x702, 8, 1)):
        size = min(size, largest)
        writer.write(address_in(awid % ports, next_page() + start), beats, awid=awid % 16,
                     size=size, burst=BURST_WRAP)
        awid += 1

    # FIXED of several beats
    for start, beats, size in ((0x100, 4, 3), (0x208, 3, largest), (0x305, 4, 0),
                               (0x402, 2, 2)):
        size = min(size, largest)
        start -= start % (1 << size) if size > 2 else 0
        writer.write(address_in(awid % ports, next_page() + start, low=True), beats,
                     awid=awid % 16, size=size, burst=BURST_FIXED)
        awid += 1
    await settle_writes_and_check(tb)


@cocotb.test()
async def write_strobes(dut):
    tb = await new_testbench(dut)
    writer = tb.writer
    rng = tb.random
    ports = tb.build.ports
    beat = tb.build.beat_bytes
    offset = 0
    patterns = [
        every_nth_byte(2), every_nth_byte(8), every_nth_byte(8, 4), every_nth_byte(4, 3),
        every_nth_byte(5), every_nth_byte(3, 1),
        lambda index, lanes: 0,
        lambda index, lanes: lanes if index % 2 else 0,
        lambda index, lanes: lanes & ~(0xF << (4 * (index % (beat // 4)))),
        lambda index, lanes: lanes & 0x0F0F_F0F0_0FF0_F00F_0F0F_F0F0_0FF0_F00F,
        lambda index, lanes: lanes & (0xA5 << (8 * (index % (beat // 8)))),
        random_strobes(rng, 0.5), random_strobes(rng, 0.9), random_strobes(rng, 0.1),
    ]
    for round_index in range(3):
        for number, pattern in enumerate(patterns):
            for beats in (1, 4, 16):
                offset += 0x1000
                port = (number + round_index) % ports
                writer.write(address_in(port, offset + 0x40 * round_index, low=number % 2 == 0),
                             beats, awid=number % 8, strobes=pattern)
    # Sparse narrow beats, and a burst that strobes nothing at all
    for size in (0, 1, 2, 3):
        offset += 0x1000
        writer.write(address_in(0, offset + 3), 8, awid=1, size=size,
                     strobes=random_strobes(rng, 0.6))
    writer.write(address_in(0, offset + 0x1000), 4, awid=2, strobes=lambda index, lanes: 0)
    await settle_writes_and_check(tb)


@cocotb.test()
async def write_mps_cuts(dut):
    tb = await new_testbench(dut)
    writer = tb.writer
    beat = tb.build.beat_bytes
    for phase, mps in enumerate((128, 256, 512)):
        await set_mps(tb, mps)
        base = 0x100000 * (phase + 1)
        for index, (start, length) in enumerate(((0x000, 4096), (0x040, 1024), (0x0C4, 700),
                                                 (0x7F0, 48), (0xE00, 512), (0x17C, 257),
                                                 (0xFC0, 64))):
            beats = (start % beat + length + beat - 1) // beat
            port = index % tb.build.ports
            writer.write(address_in(port, base + 0x1000 * index + start), beats, awid=index,
                         strobes=lambda number, lanes, start=start, length=length, beats=beats:
                         _inside(number, lanes, start, length, beat))
        # A 4 KB burst that ends on the page boundary, and one with holes at every MPS block
        writer.write(address_in(0, base + 0x10000), 4096 // beat, awid=9)
        writer.write(address_in(1 % tb.build.ports, base + 0x11000), 4096 // beat, awid=10,
                     strobes=lambda number, lanes: lanes & ~1 if number % 2 else lanes)
        await writes_done(tb)
    await settle_writes_and_check(tb)


def _inside(number, lanes, start, length, beat):
    """Strobes of beat `number` for bytes start..start+length-1 of a burst aligned to beat."""
    first = start - start % beat
    mask = 0
    for lane in range(beat):
        address = first + number * beat + lane
        if start <= address < start + length:
            mask |= 1 << lane
    return mask & lanes


@cocotb.test()
async def cfg_write_offsets(dut):
    tb = await new_testbench(dut)
    writer = tb.writer
    largest = tb.build.beat_bytes.bit_length() - 1
    for port in range(tb.build.ports):
        secondary, subordinate = port_buses(port)
        for bus in (secondary, secondary + 1, subordinate):
            for offset in (0x00, 0x02, 0x10, 0x3E):
                for size in (0, 1, 2):
                    if offset % (1 << size):
                        continue
                    writer.write(ecam_address(bus, 0, 1, offset), 1, awid=port, size=size)
        writer.write(ecam_address(secondary, 3, 5, 0x104), 1, awid=port, size=2)
        writer.write(ecam_address(secondary + 2, 31, 7, 0xFFC), 1, awid=port, size=2)
        # Strobes in part of the DW, and none at all (a CfgWr with First BE 0000)
        writer.write(ecam_address(secondary, 0, 0, 0x44), 1, awid=port, size=2,
                     strobes=lambda index, lanes: lanes & (0x6 << 4))
        writer.write(ecam_address(secondary, 0, 0, 0x48), 1, awid=port, size=2,
                     strobes=lambda index, lanes: 0)
        writer.write(address_in(port, 0x40), 2, awid=port)

    # Refused: two beats, a beat wider than a DW, full-width beats with their strobes in one DW
    # (inside and outside the DW that AWADDR names), and buses nobody claims
    secondary = port_buses(0)[0]
    beat = tb.build.beat_bytes
    writer.write(ecam_address(secondary, 0, 0, 0x10), 2, awid=1, size=2)
    writer.write(ecam_address(secondary, 0, 0, 0x18), 1, awid=1, size=3)
    writer.write(ecam_address(secondary, 0, 0, beat), 1, awid=1, size=largest,
                 strobes=lambda index, lanes: 0x3)
    writer.write(ecam_address(secondary, 0, 0, beat), 1, awid=1, size=largest,
                 strobes=lambda index, lanes: 0x3 << 24)
    writer.write(ecam_address(0xF0, 0, 0, 0), 1, awid=2, size=2)
    writer.write(0x10, 3, awid=2)
    await settle_writes_and_check(tb)


@cocotb.test()
async def cfg_write_status(dut):
    tb = await new_testbench(dut, timeout_ticks=4000)
    await set_crs_retry(tb, delay=2, limit=2, prescaler=16)
    secondary = port_buses(0)[0]
    plan = fault_plan(tb.devices[0])
    for error_all_ones in (False, True):
        await tb.configure(error_all_ones=error_all_ones, timeout_ticks=4000)
        await set_crs_retry(tb, delay=2, limit=2, prescaler=16)
        # SC, UR, CA, CRS then SC, and CRS past the limit
        for kinds in ((None,), ("ur",), ("ca",), ("crs", None), ("crs", "crs", "crs")):
            plan += list(kinds)
            tb.writer.write(ecam_address(secondary, 0, 0, 0x10), 1, awid=3, size=2)
            await tb.writer.wait()
        await writes_done(tb)
    await settle_writes_and_check(tb)


@cocotb.test()
async def cfg_write_then_mem_write(dut):
    """One ID writes a configuration register and then memory, on one port and across
    ports; its B responses keep AW order although memory writes get an early B."""
    tb = await new_testbench(dut)
    ports = tb.build.ports
    other = 1 % ports
    throttle_writes(tb, w_stall=0.2, b_stall=0.3)
    writer = tb.writer
    for device in tb.devices:
        device.latency = 300
    secondary = port_buses(0)[0]
    for round_index in range(6):
        writer.write(ecam_address(secondary, 0, 0, 0x10 + 4 * round_index), 1, awid=5, size=2)
        writer.write(address_in(0, 0x2000 * round_index), 4, awid=5)
        writer.write(address_in(other, 0x2000 * round_index + 0x40), 2, awid=5)
        writer.write(0x40, 2, awid=5)
        writer.write(ecam_address(port_buses(other)[0], 0, 0, 0x20), 1, awid=5, size=2)
        writer.write(address_in(0, 0x2000 * round_index + 0x1000), 1, awid=6)
        writer.write(ecam_address(0xF0, 0, 0, 0), 1, awid=5, size=2)
    await writes_done(tb)
    unthrottle_writes(tb)
    await settle_writes_and_check(tb)


@cocotb.test()
async def write_sparse_then_read(dut):
    """A sparse 4 KB write becomes many MWr TLPs. A read accepted after its B must see every
    byte of it, and a read accepted before may see either."""
    tb = await new_testbench(dut)
    writer = tb.writer
    beat = tb.build.beat_bytes
    for link in tb.links:
        link.tx_ready_prob = 0.5
    device = tb.devices[0]
    base = address_in(0, 0x30000)
    handle = writer.write(base, 4096 // beat, awid=1, strobes=every_nth_byte(8))
    early = tb.read(base, 4096 // beat, arid=2)
    await wait_b(tb, handle)
    after = tb.read(base, 4096 // beat, arid=3)
    narrow = writer.write(base + 0x1000, 4, awid=1, size=2, strobes=every_nth_byte(2, 1))
    await wait_b(tb, narrow)
    after_narrow = tb.read(base + 0x1000, 1, size=4, arid=3)
    await writes_done(tb)
    await tb.wait_idle()
    for event, start, length in ((after, base, 4096), (after_narrow, base + 0x1000, 16)):
        data = bytes(event.data.data)
        expect = bytes(device.read_byte(start + index) for index in range(length))
        if data != expect:
            first = next(index for index in range(length) if data[index] != expect[index])
            tb.model.error(f"read after B at {start:#x}: byte {first} is {data[first]:#04x}, "
                           f"the write left {expect[first]:#04x}")
    tb.log.info(f"read before B returned {len(early.data.data)} bytes")
    for link in tb.links:
        link.tx_ready_prob = 1.0
    await settle_writes_and_check(tb)


@cocotb.test()
async def read_before_write_data(dut):
    """A master issues AW, then a read, and sends W only once the read has returned."""
    tb = await new_testbench(dut)
    writer = tb.writer
    for round_index, (write_port, read_port) in enumerate(((0, 0), (0, 1 % tb.build.ports),
                                                           (1 % tb.build.ports, 0))):
        earlier = writer.write(address_in(write_port, 0x800 * round_index), 2, awid=4)
        await wait_b(tb, earlier)
        handle = writer.write(address_in(write_port, 0x800 * round_index + 0x100), 4, awid=4,
                              hold_w=True)
        read = tb.read(address_in(read_port, 0x800 * round_index + 0x200), 2, arid=7)
        for _ in range(200):
            await ClockCycles(dut.clk, 16)
            if read.is_set():
                break
        if not read.is_set():
            tb.model.error(f"round {round_index}: read to port {read_port} not answered in "
                           f"3200 cycles while the write before it waits for its W beats")
            writer.send_w(handle)
            break
        writer.send_w(handle)
        await wait_b(tb, handle)
    await settle_writes_and_check(tb)


@cocotb.test()
async def cfg_crs_retry(dut):
    """CRS on configuration reads and writes: visibility, re-issue delay and limit."""
    tb = await new_testbench(dut, timeout_ticks=4000)
    secondary = port_buses(0)[0]
    plan = fault_plan(tb.devices[0])
    for visible in (True, False):
        await tb.configure(crs_visible=visible, timeout_ticks=4000)
        await set_crs_retry(tb, delay=3, limit=2, prescaler=16)
        cases = [
            (0x00, 2, ("crs",) if visible else ("crs", None)),
            (0x00, 1, ("crs",) if visible else ("crs", "crs", None)),
            (0x01, 0, ("crs", None)),
            (0x02, 1, ("crs", None)),
            (0x10, 2, ("crs", "crs", "crs")),
            (0x08, 2, ("crs", "crs", None)),
        ]
        for offset, size, kinds in cases:
            plan += list(kinds)
            tb.read(ecam_address(secondary, 0, 0, offset), 1, size=size, arid=2)
            await tb.wait_idle()
        for kinds in (("crs", None), ("crs", "crs", "crs")):
            plan += list(kinds)
            tb.writer.write(ecam_address(secondary, 0, 0, 0), 1, awid=3, size=2)
            await tb.writer.wait()
    await settle_writes_and_check(tb)


async def _write_throughput(dut, mps):
    tb = await new_testbench(dut)
    await set_mps(tb, mps, ports=[0])
    beat = tb.build.beat_bytes
    bursts = 160
    for index in range(bursts):
        tb.writer.write(address_in(0, 4096 * index), 4096 // beat, awid=index % 16)
    await writes_done(tb)
    log = [(cycle, payload) for port, cycle, payload in tb.model.writes.mwr_log if port == 0]
    total = sum(payload for _, payload in log)
    running = 0
    begin = end = None
    for cycle, payload in log:
        running += payload
        if begin is None and running >= total // 4:
            begin = (cycle, running)
        if end is None and running >= 3 * total // 4:
            end = (cycle, running)
    rate = (end[1] - begin[1]) / max(1, end[0] - begin[0])
    share = rate / beat
    needed = LINK_SHARE * 64 / beat
    tb.log.info(f"{len(log)} MWr TLPs, {total} bytes")
    line = (f"TARGET write_throughput_mps{mps}: {100 * share:.1f}% of the data path "
            f"({rate:.1f} bytes per cycle, {rate * 0.533:.1f} GB/s at 533 MHz)")
    tb.log.info(f"{line} (>= {100 * needed:.1f}%, the 31.5 GB/s link)")
    if share < needed:
        tb.model.error(f"MPS {mps}: host writes reach {100 * share:.1f}% of the data path, the "
                       f"link needs {100 * needed:.1f}%")
    await settle_writes_and_check(tb)


@cocotb.test()
async def write_throughput_mps128(dut):
    await _write_throughput(dut, 128)


@cocotb.test()
async def write_throughput_mps256(dut):
    await _write_throughput(dut, 256)


@cocotb.test()
async def write_throughput_mps512(dut):
    await _write_throughput(dut, 512)


@cocotb.test()
async def smoke_writes(dut):
    tb = await new_testbench(dut)
    throttle(tb, r_stall=0.2, tx_ready=0.8)
    throttle_writes(tb)
    rng = tb.random
    largest = tb.build.beat_bytes.bit_length() - 1
    ids = 1 << tb.build.axi_id_bits
    for port in range(tb.build.ports):
        secondary = port_buses(port)[0]
        tb.writer.write(address_in(port, 0x40), 4, awid=port % ids)
        tb.writer.write(address_in(port, 0x1F08, low=True), 4, awid=(port + 1) % ids, size=2,
                        burst=BURST_WRAP)
        tb.writer.write(address_in(port, 0x3003), 3, awid=port % ids,
                        strobes=random_strobes(rng, 0.4))
        tb.writer.write(ecam_address(secondary, 0, 0, 0x3E), 1, awid=(port + 2) % ids, size=1)
        tb.read(address_in(port, 0x40), 4, arid=port % ids)
    for _ in range(40):
        port = rng.randrange(tb.build.ports)
        offset = (rng.randrange(16) << 12) | (rng.randrange(0x800) & ~0x3F)
        tb.writer.write(address_in(port, offset), rng.choice([1, 2, 8]), awid=rng.randrange(ids),
                        size=rng.choice([largest, largest, 2]), burst=BURST_INCR)
    await writes_done(tb)
    await tb.wait_idle()
    unthrottle(tb)
    unthrottle_writes(tb)
    await settle_writes_and_check(tb)


@cocotb.test()
async def cfg_write_endpoint(dut):
    """Configuration writes to a cocotbext-pcie endpoint, read back through the block and
    compared with the endpoint's own registers."""
    from env.device import PcieEndpointDevice
    tb = await new_testbench(dut)
    base = address_in(0, 0, low=True)
    endpoint = PcieEndpointDevice(0, tb.links[0], base, bar_size=1 << 16, latency=60)
    endpoint.clock = tb.clock
    link = tb.links[0]
    link.listeners.remove(tb.devices[0])
    link.listeners.append(endpoint)
    link.source = endpoint
    tb.devices[0] = endpoint
    beat = tb.build.beat_bytes
    secondary = port_buses(0)[0]
    writes = ((0x10, 0xFFFF_FFFF, 0xF), (0x10, base & 0xFFFF_FFFF, 0xF), (0x04, 0x0006, 0x3),
              (0x3C, 0x0B, 0x1))
    for register, value, enables in writes:
        address = ecam_address(secondary, 0, 0, register)
        lane = address % beat
        handle = tb.writer.write(address, 1, awid=1, size=2, data=[value << (8 * lane)],
                                 strobes=[enables << lane])
        await tb.writer.wait()
        if handle.resp != 0:
            tb.model.error(f"CfgWr to {register:#x} answered {handle.resp}")
        read = tb.read(address, 1, size=2, arid=1)
        await tb.wait_idle()
        seen = int.from_bytes(read.data.data[:4], "little")
        held = await endpoint.endpoint.read_config_register(register >> 2)
        if seen != held:
            tb.model.error(f"register {register:#x} reads {seen:#010x} through the block, the "
                           f"endpoint holds {held:#010x}")
    if not endpoint.endpoint.bus_master_enable or not endpoint.endpoint.memory_space_enable:
        tb.model.error("Command register write did not reach the endpoint")
    await settle_writes_and_check(tb)
