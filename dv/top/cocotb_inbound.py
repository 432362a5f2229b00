"""Device requests through the DMA master, interrupts and their ordering against DMA writes."""

import random

import cocotb
from cocotb.triggers import ClockCycles

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from env.device import ErrorInjector, PcieEndpointDevice
from env.events import IRQ_INTX, reset_device
from env.link import FC_NONPOSTED, FC_POSTED
from model.inbound import ReferenceCompleter, split_problems
from model.registers import CTRL, port_register

from .common import (address_in, containment_testbench, pause_pattern, settle_and_check,
                     target_line)
from .contain_common import (check_error_block, check_records, request_release, resume,
                             trigger, wait_contained, wait_events, wait_for, wait_released)

MEMORY_SIZE = 1 << 20
LENGTHS = (1, 2, 3, 4, 5, 63, 64, 65, 127, 128, 129, 255, 256, 257, 511, 512, 513, 1000, 2048,
           4096)
OFFSETS = (0, 1, 2, 3, 0x3C, 0x41, 0x7F)


def pattern_byte(address):
    return ((address * 13) ^ (address >> 8) ^ 0x5A) & 0xFF


def pattern(start, length):
    return bytes(pattern_byte(start + index) for index in range(length))


class CompletionCatcher:
    """Completions the block sends on a port, by tag."""

    def __init__(self, port):
        self.port = port
        self.by_tag = {}
        self.cycles = {}

    def on_tx_tlp(self, port, tlp, cycle):
        if port == self.port and tlp.is_completion():
            self.by_tag.setdefault(tlp.tag, []).append(tlp)
            self.cycles.setdefault(tlp.tag, []).append(cycle)


class BChannelWatch:
    """Cycles of every B handshake on the DMA master."""

    def __init__(self, tb):
        self.dut = tb.dut
        self.cycles = []
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        if int(self.dut.m_axi_bvalid.value) and int(self.dut.m_axi_bready.value):
            self.cycles.append(cycle)


async def _start(dut, **settings):
    tb = await containment_testbench(dut, timeout_ticks=40, tick_prescaler=0, **settings)
    tb.model.containment.accept_completions = True
    tb.memory.write(0, pattern(0, MEMORY_SIZE))
    return tb


async def _set_mps(tb, port, mps):
    regs = tb.model.registers
    value = regs._ctrl_value(tb.model.ports[port]) & ~(7 << 12)
    value |= ((mps // 128).bit_length() - 1) << 12
    await tb.write_register(port_register(port, CTRL), value)


def _requester(tb, port):
    return tb.devices[port].bus << 8


async def _np_room(tb, port, sent):
    """Keep the device inside the 32 non-posted header credits the port advertises."""
    link = tb.links[port]
    await wait_for(tb, lambda: sent - link.released[FC_NONPOSTED][0] < 32, 20000,
                   f"non-posted credits released on port {port}")


async def _finish(tb):
    await tb.wait_idle(limit=100000)
    await check_error_block(tb)
    check_records(tb)
    await settle_and_check(tb)


@cocotb.test()
async def dma_read_sizes(dut):
    """Device reads of every size and alignment at RCB 64 and 128 and MPS 128 to 512, each
    checked against the completer rules, against memory and against cocotbext-pcie's root
    complex."""
    tb = await _start(dut)
    port = 0
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    reference = ReferenceCompleter(0, MEMORY_SIZE)
    await reference.load(0, pattern(0, MEMORY_SIZE))
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    sent = 0
    tag = 0
    different = 0
    for rcb in (64, 128):
        await tb.configure(rcb=rcb, timeout_ticks=40, tick_prescaler=0)
        for mps in (128, 256, 512):
            await _set_mps(tb, port, mps)
            requests = []
            for length in LENGTHS:
                for offset in OFFSETS:
                    address = 0x10000 + 0x2000 * (len(requests) % 32) + offset
                    if (address & 0xFFF) + length > 0x1000:
                        address &= ~0xFFF
                    await _np_room(tb, port, sent)
                    request = injector.memory_read(address, length,
                                                   requester_id=_requester(tb, port),
                                                   tag=tag).tlp
                    requests.append(request)
                    sent += 1
                    tag = (tag + 1) % 256
                    if len(requests) % 16 == 0:
                        await _drain(tb, catcher, requests[-16:])
            await _drain(tb, catcher, requests[-(len(requests) % 16 or 16):])
            for request in requests:
                got = catcher.by_tag.pop(request.tag, [])
                for problem in split_problems(request, got, rcb, mps, pattern_byte):
                    tb.model.error(f"RCB {rcb} MPS {mps} MRd {request.address:#x} "
                                   f"{request.get_be_byte_count()} bytes: {problem}")
                expected = await reference.complete(request, rcb, mps)
                if b"".join(bytes(cpl.data) for cpl in got) != \
                        b"".join(bytes(cpl.data) for cpl in expected):
                    tb.model.error(f"RCB {rcb} MPS {mps} MRd {request.address:#x}: payload "
                                   f"differs from the reference root complex")
                elif [len(cpl.data) for cpl in got] != [len(cpl.data) for cpl in expected]:
                    different += 1
    tb.log.info(f"{sent} device reads checked, {different} split differently from the "
                f"reference root complex")
    await _finish(tb)


async def _drain(tb, catcher, requests):
    def answered():
        for request in requests:
            got = catcher.by_tag.get(request.tag)
            if not got:
                return False
            if sum(len(cpl.data) for cpl in got) < 4 * request.length - 3 \
                    and int(got[-1].status) == 0 and got[-1].byte_count > len(got[-1].data):
                return False
        return True
    if not await wait_for(tb, answered, 20000, f"completions for {len(requests)} device reads"):
        raise AssertionError(f"device reads not answered: {tb.model.errors[-1]}")


@cocotb.test()
async def dma_zero_length(dut):
    """A zero-length device read gets a one-DW CplD and makes no AXI read; a zero-length write
    changes nothing."""
    tb = await _start(dut)
    port = 1
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    before = tb.dma.issued[port]
    read = _read_template(0x3000, 4, 7)
    read.requester_id = PcieId.from_int(_requester(tb, port))
    read.first_be = 0
    write = Tlp()
    write.fmt_type = TlpType.MEM_WRITE
    write.requester_id = PcieId.from_int(_requester(tb, port))
    write.set_addr_be_data(0x3100, b"\x00\x00\x00\x00")
    write.first_be = 0
    injector._send_tlp("dma", read, "zero-length MRd")
    injector._send_tlp("dma", write, "zero-length MWr")
    await wait_for(tb, lambda: 7 in catcher.by_tag, 5000, "completion of the zero-length read")
    got = catcher.by_tag.get(7, [])
    if len(got) != 1 or len(got[0].data) != 4:
        tb.model.error(f"zero-length read answered with {len(got)} completions")
    await ClockCycles(dut.clk, 500)
    if tb.dma.issued[port] != before:
        tb.model.error(f"{tb.dma.issued[port] - before} AXI transactions for zero-length "
                       f"requests")
    if tb.memory.read(0x3100, 4) != pattern(0x3100, 4):
        tb.model.error("zero-length write changed memory")
    await _finish(tb)


@cocotb.test()
async def dma_write_sizes(dut):
    """Device writes of every size and alignment reach memory, and a device read after its
    own write returns the new data."""
    tb = await _start(dut)
    port = 2
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    generator = random.Random(tb.seed)
    expected = bytearray(pattern(0, MEMORY_SIZE))
    posted = 0
    for length in LENGTHS[:-2] + (512,):
        for offset in OFFSETS:
            address = 0x40000 + 0x1000 * (posted % 64) + offset
            if (address & 0xFFF) + length > 0x1000:
                address &= ~0xFFF
            data = bytes(generator.getrandbits(8) for _ in range(length))
            link = tb.links[port]
            await wait_for(tb, lambda: posted - link.released[FC_POSTED][0] < 48, 20000,
                           "posted credits released")
            injector.memory_write(address, data, requester_id=_requester(tb, port))
            expected[address:address + length] = data
            posted += 1
    await ClockCycles(dut.clk, 3000)
    for start in range(0x40000, 0x80000, 0x1000):
        if tb.memory.read(start, 0x1000) != bytes(expected[start:start + 0x1000]):
            tb.model.error(f"memory page {start:#x} differs after the device writes")
            break

    # Read after own write
    address = 0x40000 + 0x41
    fresh = bytes(generator.getrandbits(8) for _ in range(100))
    injector.memory_write(address, fresh, requester_id=_requester(tb, port))
    request = injector.memory_read(address, 100, requester_id=_requester(tb, port), tag=9).tlp
    await wait_for(tb, lambda: 9 in catcher.by_tag and sum(len(c.data) for c in
                                                           catcher.by_tag[9]) >= 100,
                   5000, "completions of the read after the write")
    expected[address:address + 100] = fresh
    for problem in split_problems(request, catcher.by_tag.get(9, []), 64, 128,
                                  lambda byte: expected[byte]):
        tb.model.error(f"read after write: {problem}")
    await _finish(tb)


@cocotb.test()
async def dma_unsupported(dut):
    """An IO read gets a UR completion and counts UNSUPPORTED_REQ."""
    tb = await _start(dut)
    port = 3
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    injector.io_read(requester_id=_requester(tb, port), tag=12)
    await ClockCycles(dut.clk, 500)
    await _finish(tb)


@cocotb.test()
async def dma_endpoint_master(dut):
    """cocotbext-pcie's endpoint as DMA master through the link adapter: its own reads and
    writes of host memory, checked by the endpoint's requester."""
    tb = await _start(dut)
    port = 0
    endpoint = PcieEndpointDevice(port, tb.links[port], address_in(port, 0), bar_size=1 << 16)
    endpoint.clock = tb.clock
    endpoint.endpoint.bus_master_enable = True
    link = tb.links[port]
    link.listeners.remove(tb.devices[port])
    link.listeners.append(endpoint)
    link.source = endpoint
    tb.devices[port] = endpoint
    function = endpoint.endpoint
    task = cocotb.start_soon(function.mem_read(0x5000, 700, timeout=40, timeout_unit="us"))
    await wait_for(tb, task.done, 100000, "endpoint DMA read")
    if task.done():
        data = task.result()
        if data != pattern(0x5000, 700):
            tb.model.error("endpoint DMA read returned wrong data")
    task = cocotb.start_soon(function.mem_write(0x6003, b"\xA5" * 300))
    await wait_for(tb, task.done, 100000, "endpoint DMA write")
    await ClockCycles(dut.clk, 2000)
    if tb.memory.read(0x6003, 300) != b"\xA5" * 300:
        tb.model.error("endpoint DMA write did not reach memory")
    await _finish(tb)


@cocotb.test()
async def dma_rx_overflow(dut):
    """Posted writes beyond the advertised credits while the DMA master's AW is held: the
    first one past the credits is an RX_OVERFLOW, fatal to the port."""
    tb = await _start(dut)
    port = 1
    aw = tb.memory.write_if.aw_channel
    aw.set_pause_generator(iter(lambda: True, False))
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    link = tb.links[port]
    overflowed = False
    for index in range(80):
        await wait_for(tb, lambda: not link.rx_beats and link.rx_current is None, 2000,
                       "device write taken")
        outstanding = index - link.released[FC_POSTED][0]
        sent = injector.memory_write(0x8000 + 0x40 * index, pattern(0x8000, 64),
                                     requester_id=_requester(tb, port))
        if outstanding >= 64 and not overflowed:
            overflowed = True
            sent.kind = "overflow"
    if not overflowed:
        tb.model.error("the port released posted credits with AW held, no overflow reached")
    await ClockCycles(dut.clk, 200)
    resume(aw)
    await _finish(tb)


@cocotb.test()
async def intx_after_dma_write(dut):
    """DR-5: a device writes a descriptor and asserts INTA. The INTx record must not leave
    before the write's B."""
    tb = await _start(dut)
    port = 2
    watch = BChannelWatch(tb)
    b_channel = tb.memory.write_if.b_channel
    b_channel.set_pause_generator(iter(lambda: True, False))
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    injector.memory_write(0x9000, pattern(0x10, 64), requester_id=_requester(tb, port))
    injector.intx(0, True, requester_id=_requester(tb, port))
    await ClockCycles(dut.clk, 1000)
    early = tb.irq.of_kind(IRQ_INTX)
    if early:
        tb.model.error(f"INTx record at cycle {early[0][0]} while the write's B is held")
    resume(b_channel)
    await wait_for(tb, lambda: tb.irq.of_kind(IRQ_INTX), 5000, "INTx record after B")
    records = tb.irq.of_kind(IRQ_INTX)
    if records and watch.cycles and records[0][0] <= watch.cycles[0]:
        tb.model.error(f"INTx record at {records[0][0]}, B at {watch.cycles[0]}")
    injector.intx(0, False, requester_id=_requester(tb, port))
    await wait_for(tb, lambda: len(tb.irq.of_kind(IRQ_INTX)) >= 2, 5000, "INTx deassert record")
    await _finish(tb)


@cocotb.test()
async def intx_levels(dut):
    """INTA asserted by two devices with overlapping levels: the pin's level is the OR across
    ports, so only the first assert and the last deassert send a record."""
    tb = await _start(dut)
    first = ErrorInjector(tb.links[0], tb.model.ports[0].requester_id)
    second = ErrorInjector(tb.links[1], tb.model.ports[1].requester_id)
    steps = [(first, True), (second, True), (first, False), (second, True), (second, False)]
    counts = []
    for injector, level in steps:
        injector.intx(0, level, requester_id=0x0100)
        await ClockCycles(dut.clk, 300)
        counts.append(len(tb.irq.of_kind(IRQ_INTX)))
    if counts != [1, 1, 1, 1, 2]:
        tb.model.error(f"INTx records after each step {counts}, expected [1, 1, 1, 1, 2]")
    records = tb.irq.of_kind(IRQ_INTX)
    if len(records) == 2 and records[0][5] == records[1][5]:
        tb.model.error("assert and deassert records carry the same data")
    # INTB asserted on port 0 drops when the port is contained
    first.intx(1, True, requester_id=0x0100)
    await ClockCycles(dut.clk, 300)
    await trigger(tb, 0)
    await wait_contained(tb, 0)
    await ClockCycles(dut.clk, 300)
    records = tb.irq.of_kind(IRQ_INTX)
    if len(records) != 4:
        tb.model.error(f"{len(records)} INTx records after INTB was asserted and its port "
                       f"contained, 4 expected")
    await request_release(tb, 0)
    await wait_released(tb, 0)
    await _finish(tb)


@cocotb.test()
async def host_read_after_inbound_write(dut):
    """A host read's completion after a device write waits until the write is visible (B),
    and a completion with RO set passes it."""
    tb = await _start(dut)
    port = 3
    device = tb.devices[port]
    device.latency = 400
    device.order = "fifo"
    watch = BChannelWatch(tb)
    b_channel = tb.memory.write_if.b_channel
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    for relaxed in (False, True):
        b_channel.set_pause_generator(iter(lambda: True, False))
        if relaxed:
            original = device.complete

            def complete_ro(tlp, fault, original=original):
                cpls = original(tlp, fault)
                for cpl in cpls:
                    cpl.attr = 2
                return cpls

            device.complete = complete_ro
        event = tb.read(address_in(port, 0x200 * (1 + relaxed)), 2, arid=7)
        await wait_for(tb, lambda: tb.model.port_models[port].open, 2000, "host read issued")
        injector.memory_write(0xA000, pattern(0x20, 64), requester_id=_requester(tb, port))
        await ClockCycles(dut.clk, 1500)
        answered = event.is_set()
        if answered and not relaxed:
            tb.model.error("host read returned while the device write before its completion "
                           "waited for B")
        if relaxed and not answered:
            tb.model.error("host read with RO completions waited for the device write")
        held_b = len(watch.cycles)
        resume(b_channel)
        await wait_events(tb, [event])
        await wait_for(tb, lambda: len(watch.cycles) > held_b, 5000, "B of the device write")
        if relaxed:
            device.complete = original
    await _finish(tb)


@cocotb.test()
async def dma_backpressure(dut):
    """Device reads and writes on every port with random backpressure on every DMA master
    channel and on the record stream."""
    tb = await _start(dut)
    for index, channel in enumerate((tb.memory.write_if.aw_channel, tb.memory.write_if.w_channel,
                                     tb.memory.write_if.b_channel, tb.memory.read_if.ar_channel,
                                     tb.memory.read_if.r_channel)):
        channel.set_pause_generator(pause_pattern(tb.seed + index, 0.4))
    tb.irq.random = random.Random(tb.seed)
    tb.irq.ready_prob = 0.5
    catchers = []
    sent = [0] * tb.build.ports
    for port in range(tb.build.ports):
        catcher = CompletionCatcher(port)
        tb.links[port].listeners.append(catcher)
        catchers.append(catcher)
    for round_index in range(8):
        for port in range(tb.build.ports):
            injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
            address = 0x20000 * (port + 1) + 0x800 * round_index
            injector.memory_write(address, pattern(address ^ 0x55, 256),
                                  requester_id=_requester(tb, port))
            await _np_room(tb, port, sent[port])
            injector.memory_read(address + 0x400, 300, requester_id=_requester(tb, port),
                                 tag=round_index)
            sent[port] += 1
            injector.intx(port % 4, round_index % 2 == 0, requester_id=_requester(tb, port))
    await ClockCycles(dut.clk, 8000)
    for port, catcher in enumerate(catchers):
        for tag in range(8):
            address = 0x20000 * (port + 1) + 0x800 * tag + 0x400
            request = _read_template(address, 300, tag)
            for problem in split_problems(request, catcher.by_tag.get(tag, []), 64, 128,
                                          pattern_byte):
                tb.model.error(f"port {port} device read {tag}: {problem}")
            written = tb.memory.read(address - 0x400, 256)
            if written != pattern((address - 0x400) ^ 0x55, 256):
                tb.model.error(f"port {port} device write {tag} not in memory")
    await _finish(tb)


def _read_template(address, length, tag):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ
    tlp.tag = tag
    tlp.set_addr_be(address, length)
    return tlp


@cocotb.test()
async def dma_throughput(dut):
    """Device reads and writes of 512 bytes on every port at once, bytes per cycle on the DMA
    master's R and W channels."""
    tb = await _start(dut)
    for port in range(tb.build.ports):
        await _set_mps(tb, port, 512)
    samples = {"r": 0, "w": 0}

    def sample(cycle):
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
            samples["r"] += 1
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
            samples["w"] += 1

    start = tb.cycle
    tb.clock.samplers.append(sample)
    count = 96

    async def device(port):
        injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        link = tb.links[port]
        for index in range(count):
            await wait_for(tb, lambda: index - link.released[FC_NONPOSTED][0] < 28
                           and index - link.released[FC_POSTED][0] < 56
                           and len(link.rx_beats) < 32, 20000, "credits")
            address = 0x1000 * (index % 128) + 0x40000 * port
            injector.memory_read(address, 512, requester_id=_requester(tb, port),
                                 tag=index % 256)
            injector.memory_write(address + 0x800, pattern(address, 512),
                                  requester_id=_requester(tb, port))

    tasks = [cocotb.start_soon(device(port)) for port in range(tb.build.ports)]
    await wait_for(tb, lambda: all(task.done() for task in tasks), 200000, "device traffic")
    await ClockCycles(dut.clk, 2000)
    beats = tb.build.ports * count * 512 // tb.build.beat_bytes
    elapsed = tb.cycle - start
    for channel in ("r", "w"):
        rate = samples[channel] / max(1, elapsed)
        target_line(tb, f"dma_throughput_{channel}", f"{samples[channel]} of {beats} beats, "
                    f"{rate:.3f} beats per cycle over {elapsed} cycles",
                    "no stated target; the link carries 0.924 beats per cycle per port")
        if samples[channel] < beats:
            tb.model.error(f"DMA {channel.upper()}: {samples[channel]} of {beats} beats moved")
    await _finish(tb)


@cocotb.test()
async def dma_axi_error(dut):
    """A device read that runs past the end of memory gets SLVERR on AXI and ends with CA for
    the remaining bytes, and a device write there gets SLVERR on B. Each counts one
    DMA_AXI_ERROR."""
    tb = await _start(dut)
    port = 0
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    injector.memory_read(MEMORY_SIZE - 0x40, 256, requester_id=_requester(tb, port), tag=21)
    await wait_for(tb, lambda: 21 in catcher.by_tag and int(catcher.by_tag[21][-1].status),
                   5000, "CA completion after the AXI error")
    got = catcher.by_tag.get(21, [])
    good = b"".join(bytes(cpl.data) for cpl in got if int(cpl.status) == 0)
    if not good.startswith(pattern(MEMORY_SIZE - 0x40, 0x40)[:len(good)]):
        tb.model.error("data before the AXI error differs from memory")
    if got and int(got[-1].status) != 4:
        tb.model.error(f"last completion status {int(got[-1].status)}, CA expected")
    tb.model.containment.occur(port, "DMA_AXI_ERROR", tb.cycle)
    injector.memory_write(MEMORY_SIZE + 0x100, pattern(0, 64), requester_id=_requester(tb, port))
    await ClockCycles(dut.clk, 1000)
    tb.model.containment.occur(port, "DMA_AXI_ERROR", tb.cycle)
    await _finish(tb)


@cocotb.test()
async def dma_reset_traffic(dut):
    """Reset while devices read and write on every port and the host reads, then a host read
    and a device write in the first cycle after reset."""
    tb = await _start(dut)
    for port in range(tb.build.ports):
        injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        for index in range(8):
            injector.memory_write(0x30000 * (port + 1) + 0x100 * index, pattern(index, 128),
                                  requester_id=_requester(tb, port))
            injector.memory_read(0x30000 * (port + 1) + 0x100 * index, 128,
                                 requester_id=_requester(tb, port), tag=index)
        tb.read(address_in(port, 0x1000), 4, arid=port)
    await ClockCycles(dut.clk, 150)
    tb.scoreboard.enabled = False
    tb.monitor.enabled = False
    for device in tb.devices:
        reset_device(device)
    await tb.reset()
    tb.scoreboard.enabled = True
    tb.monitor.enabled = True
    tb.model.containment.accept_completions = True
    injector = ErrorInjector(tb.links[0], tb.model.ports[0].requester_id)
    await tb.configure(timeout_ticks=40, tick_prescaler=0)
    await tb.link_up()
    event = tb.read(address_in(0, 0x2000), 4, arid=1)
    injector.memory_write(0x7000, pattern(0x77, 64), requester_id=_requester(tb, 0))
    await wait_events(tb, [event])
    await ClockCycles(dut.clk, 1000)
    if tb.memory.read(0x7000, 64) != pattern(0x77, 64):
        tb.model.error("device write after reset did not reach memory")
    await _finish(tb)
