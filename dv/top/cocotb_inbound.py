"""Device requests through the DMA master, interrupts and their ordering against DMA writes."""

import random
import struct

import cocotb
from cocotb.triggers import ClockCycles

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from env.device import (MSG_ERR_COR, MSG_ERR_FATAL, MSG_ERR_NONFATAL, ErrorInjector,
                        InjectedTlp, PcieEndpointDevice)
from env.events import (IRQ_ERR_COR, IRQ_ERR_FATAL, IRQ_ERR_NONFATAL, IRQ_INTX, IRQ_MSI,
                        link_down, link_up, reset_device)
from env.link import FC_NONPOSTED, FC_POSTED
from env.memory import FaultyMemory, TwoSlaveMemory
from env.testbench import Testbench
from env.tlp_codec import Beat, header_int
from model.inbound import (DMA_CTRL, DMA_ENABLE, DMA_WINDOW, MSI_ENABLE, MSI_WINDOW,
                           InboundRecords, ReferenceCompleter, mps_cut_lengths, split_problems,
                           window_reads, window_writes)
from model.errors import (CONTAIN_CTRL, CONTAIN_FATAL_MSG, CONTAIN_STATUS, KIND,
                          error_count_register, error_register)
from model.errors import (CONTAIN_STATE_IRQ, ERR_FIRST, ERR_FIRST_VALID, ERR_MASK, ERR_SEVERITY0,
                          ERR_STATUS, LATE_DROPPED, STATE_RUNNING)
from model.credits import ADVERTISEMENT, HOLD_LIMIT, MINIMUM
from model.interrupts import IntxRecords
from env.events import IRQ_EVENT
from model.dma import GRANULE_RESET, GRANULE_SHIFT, PORT_BITS, WRITE_ORDER
from model.registers import CTRL, GLOBAL_DMA_CTRL, counter_register, port_register
from model.writes import max_payload_bytes

from .common import (ReceiveWatch, address_in, containment_testbench, pause_pattern,
                     settle_and_check, target_line)
from .contain_common import (check_error_block, check_records, clear_errors, enable_records,
                             hold, message_bits, read_state, request_release, resume, trigger,
                             wait_contained, wait_events, wait_for, wait_released)

MEMORY_SIZE = 1 << 20
LENGTHS = (1, 2, 3, 4, 5, 63, 64, 65, 127, 128, 129, 255, 256, 257, 511, 512, 513, 1000, 2048,
           4096)
OFFSETS = (0, 1, 2, 3, 0x3C, 0x41, 0x7F)

# Attribute bits of a TLP header
RO = 2
IDO = 4

# MSI windows, one below 4 GiB for MWr32 and one above for MWr64
MSI_BASE_32 = 0xFEE0_0000
MSI_BASE_64 = 0x7_FEE0_0000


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
        self.order = []

    def on_tx_tlp(self, port, tlp, cycle):
        if port == self.port and tlp.is_completion():
            self.by_tag.setdefault(tlp.tag, []).append(tlp)
            self.cycles.setdefault(tlp.tag, []).append(cycle)
            self.order.append(tlp.tag)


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
                cuts = [len(cpl.data) for cpl in got]
                if cuts != mps_cut_lengths(request, mps):
                    tb.model.error(f"RCB {rcb} MPS {mps} MRd {request.address:#x} "
                                   f"{request.get_be_byte_count()} bytes: completions of "
                                   f"{cuts} bytes, cut at MPS {mps_cut_lengths(request, mps)}")
                expected = await reference.complete(request, rcb, mps)

                # The reference cuts differently but legally, so the rules must accept it too
                for problem in split_problems(request, expected, rcb, mps, pattern_byte):
                    tb.model.error(f"RCB {rcb} MPS {mps} MRd {request.address:#x}: the "
                                   f"reference root complex fails the same rules: {problem}")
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


def _dw_span(address, length):
    return ((address & 3) + length + 3) // 4


@cocotb.test()
async def dma_write_sizes(dut):
    """Device writes of every size and alignment up to the port's MPS, at MPS 128, 256 and 512,
    reach memory, and a device read after its own write returns the new data."""
    tb = await _start(dut)
    port = min(2, tb.build.ports - 1)
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    generator = random.Random(tb.seed)
    expected = bytearray(pattern(0, MEMORY_SIZE))
    link = tb.links[port]
    posted = 0
    for mps in (128, 256, 512):
        await _set_mps(tb, port, mps)
        for length in LENGTHS:
            for offset in OFFSETS:
                address = 0x40000 + 0x1000 * (posted % 64) + offset
                if (address & 0xFFF) + length > 0x1000:
                    address &= ~0xFFF
                if 4 * _dw_span(address, length) > mps:
                    continue
                data = bytes(generator.getrandbits(8) for _ in range(length))
                await wait_for(tb, lambda: posted - link.released[FC_POSTED][0] < 48, 20000,
                               "posted credits released")
                injector.memory_write(address, data, requester_id=_requester(tb, port))
                expected[address:address + length] = data
                posted += 1
        # Settle before MPS changes, because a queued write may see either value
        await wait_for(tb, lambda: posted == link.released[FC_POSTED][0], 20000,
                       "every device write taken")
        await ClockCycles(dut.clk, 500)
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
    for problem in split_problems(request, catcher.by_tag.get(9, []), 64, 512,
                                  lambda byte: expected[byte]):
        tb.model.error(f"read after write: {problem}")
    await _finish(tb)


@cocotb.test()
async def dma_write_above_mps(dut):
    """A device write one DW above the port's MPS, and one that crosses 4 KB, are malformed:
    dropped, counted and logged, with memory unchanged. A write of exactly MPS lands."""
    tb = await _start(dut)
    port = 1
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    await enable_records(tb, port)
    link = tb.links[port]
    landed = {}
    for mps in (128, 256, 512):
        await _set_mps(tb, port, mps)
        base = 0x50000 + 0x4000 * (mps // 256)
        # Length one DW above MPS, the same with the byte count at MPS, and a 4 KB crossing
        dropped = [(base, mps + 4), (base + 0x1001, mps), (base + 0x3FF0, 32)]
        for start, length in dropped:
            injector.memory_write(start, bytes([0xC3]) * length,
                                  requester_id=_requester(tb, port), kind="malformed")
            await ClockCycles(dut.clk, 64)
            await check_error_block(tb, [port])
            await clear_errors(tb, port)
        fits = bytes((index * 7 + mps) & 0xFF for index in range(mps))
        injector.memory_write(base + 0x2000, fits, requester_id=_requester(tb, port))
        landed[base + 0x2000] = fits
        for start, length in dropped:
            if tb.memory.read(start, length) != pattern(start, length):
                tb.model.error(f"MPS {mps}: the malformed write of {length} bytes at "
                               f"{start:#x} changed memory")
    await wait_for(tb, lambda: link.released[FC_POSTED][0] >= 12, 5000,
                   "credits of every write released")
    for address, data in landed.items():
        if tb.memory.read(address, len(data)) != data:
            tb.model.error(f"write of exactly MPS at {address:#x} not in memory")
    await _finish(tb)


def _unsupported_request(fmt_type, requester, tag):
    tlp = Tlp()
    tlp.fmt_type = fmt_type
    tlp.requester_id = PcieId.from_int(requester)
    tlp.tag = tag
    if fmt_type in (TlpType.CFG_READ_0, TlpType.CFG_READ_1, TlpType.CFG_WRITE_0,
                    TlpType.CFG_WRITE_1):
        tlp.completer_id = PcieId(0, 0, 0)
    if fmt_type in (TlpType.IO_WRITE, TlpType.CFG_WRITE_0, TlpType.CFG_WRITE_1):
        tlp.set_addr_be_data(0x104, b"\x01\x02\x03\x04")
    elif fmt_type in (TlpType.FETCH_ADD, TlpType.SWAP):
        tlp.set_addr_be_data(0x2000, b"\x01\x02\x03\x04")
    elif fmt_type in (TlpType.MEM_READ_LOCKED,):
        tlp.set_addr_be(0x2040, 8)
    else:
        tlp.set_addr_be(0x100, 4)
    return tlp


@cocotb.test()
async def dma_unsupported(dut):
    """I/O, configuration, locked and atomic requests get one UR Cpl each with Byte Count 4 and
    Lower Address 0 and count UNSUPPORTED_REQ. An unknown message is dropped and counted, and a
    vendor-defined Type 1 message is dropped silently."""
    tb = await _start(dut)

    # Only the UR completions are expected here
    tb.model.containment.accept_completions = False
    port = 3
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    kinds = (TlpType.IO_READ, TlpType.IO_WRITE, TlpType.CFG_READ_0, TlpType.CFG_WRITE_1,
             TlpType.MEM_READ_LOCKED, TlpType.FETCH_ADD, TlpType.SWAP)
    for tag, fmt_type in enumerate(kinds, start=12):
        request = _unsupported_request(fmt_type, _requester(tb, port), tag)
        injector._send_tlp("request", request, fmt_type.name)
        await wait_for(tb, lambda: tag in catcher.by_tag, 2000, f"UR for {fmt_type.name}")
        await ClockCycles(dut.clk, 32)
        await check_error_block(tb, [port])
        await clear_errors(tb, port)
        got = catcher.by_tag.get(tag, [])
        shapes = [(int(cpl.status), len(cpl.data), cpl.byte_count, cpl.lower_address,
                   int(cpl.requester_id)) for cpl in got]
        if shapes != [(1, 0, 4, 0, _requester(tb, port))]:
            tb.model.error(f"{fmt_type.name}: completions {shapes}, expected one UR Cpl with "
                           f"Byte Count 4 and Lower Address 0")

    # Messages: an unknown code counts, vendor-defined Type 1 does not
    unknown = injector.message(0x50, requester_id=_requester(tb, port))
    unknown.kind = "request"
    await ClockCycles(dut.clk, 64)
    await check_error_block(tb, [port])
    await clear_errors(tb, port)
    injector.message(0x7F, requester_id=_requester(tb, port))
    await ClockCycles(dut.clk, 64)
    await check_error_block(tb, [port])
    await _finish(tb)


class PulseMeet:
    """Cycles in which the parser drops an unsupported request and the inbound engine reports
    one of its own. The two pulses are read inside the port only to show that the stimulus
    reached the case, and the counts are checked against the model."""

    def __init__(self, tb, port):
        unit = tb.dut.u_dut.gen_port[port].u_port
        self.parser = unit.u_rx_parser.dropped_request_o
        self.engine = unit.u_ib_engine.unsupported_req_q
        self.cycles = []
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        if int(self.parser.value) and int(self.engine.value):
            self.cycles.append(cycle)


async def _narrow_dma_window(tb, port):
    """Catch the port's completions, with the model not yet expecting any, and set the DMA
    window to 0x40000 to 0x7FFFF. Gives the port's requester ID, the catcher and an injector."""
    tb.model.containment.accept_completions = False
    requester = _requester(tb, port)
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    for address, value in window_writes(DMA_WINDOW, 0x40000, 0x7F000):
        if await tb.write_register(address, value):
            tb.model.error(f"APB write {address:#05x}: PSLVERR")
    return requester, catcher, injector


@cocotb.test()
async def decode_error_same_cycle(dut):
    """An MRd outside the DMA window, which the inbound engine answers with UR, and an IORd,
    which the parser drops, sent 0 to 15 cycles apart, so that at some spacing both report in
    one cycle. Every pair adds exactly 2 to DECODE_ERROR and to the UNSUPPORTED_REQ count."""
    tb = await _start(dut)
    port = 1
    requester, catcher, injector = await _narrow_dma_window(tb, port)
    meet = PulseMeet(tb, port)
    counters = (counter_register(port, "decode_error"),
                error_count_register(port, "UNSUPPORTED_REQ"))

    met = []
    for gap in range(16):
        for address in counters:
            await tb.write_register(address, 0)
        before = len(meet.cycles)
        outside, io_read = 2 * gap, 2 * gap + 1
        injector.memory_read(0x80000 + 0x40 * gap, 16, requester_id=requester, tag=outside,
                             kind="request")
        if gap:
            await ClockCycles(dut.clk, gap)
        injector._send_tlp("request", _unsupported_request(TlpType.IO_READ, requester, io_read),
                           "IORd")
        await wait_for(tb, lambda: outside in catcher.by_tag and io_read in catcher.by_tag, 2000,
                       f"UR completions of the pair {gap} cycles apart")
        await ClockCycles(dut.clk, 16)
        if len(meet.cycles) > before:
            met.append(gap)
        for address, name in zip(counters, ("DECODE_ERROR", "UNSUPPORTED_REQ count")):
            counted = await tb.read_register(address)
            if counted != 2:
                tb.model.error(f"pair {gap} cycles apart: {name} {counted}, expected 2")

    tb.log.info(f"parser and inbound engine reported in one cycle for the pairs {met} cycles "
                f"apart")
    if not met:
        tb.model.error("no spacing made the parser and the inbound engine report in one cycle")
    for address, value in window_writes(DMA_WINDOW, 0, 0xFFFF_FFFF_FFFF_F000):
        await tb.write_register(address, value)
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
    """Posted writes while the DMA master's AW is held: every write inside the advertised
    credits is taken without a stall, and the first one past them is an RX_OVERFLOW, fatal
    to the port. Nothing is sent after it, because every later TLP is past the credits too
    and meets the containment in a window where either count is right."""
    tb = await _start(dut)
    port = 1
    aw = tb.memory.write_if.aw_channel
    hold(aw)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    link = tb.links[port]
    overflowed = False
    for index in range(80):
        if not await wait_for(tb, lambda: not link.rx_beats and link.rx_current is None, 2000,
                              f"device write {index - 1} taken"):
            tb.log.info(f"write {index - 1} not taken: {link.released[FC_POSTED]} posted "
                        f"credits released, rx_ready {int(link.sig['rx_ready'].value)}")
            break
        outstanding = index - link.released[FC_POSTED][0]
        sent = injector.memory_write(0x8000 + 0x40 * index, pattern(0x8000, 64),
                                     requester_id=_requester(tb, port))
        if outstanding >= 64:
            overflowed = True
            sent.kind = "overflow"
            break
    if not overflowed:
        tb.model.error("the port released posted credits with AW held, no overflow reached")
    await wait_contained(tb, port)
    episodes = [(episode.trigger, episode.cause)
                for episode in tb.model.containment.episodes[port]]
    tb.log.info(f"link disable rose at {tb.followers[port].rises}, model episodes {episodes}, "
                f"{link.rx_tlp_count} TLPs received, {link.released[FC_POSTED]} posted credits "
                f"released")
    resume(aw)
    await _finish(tb)


class ReleaseCounter:
    """Posted releases on fc_release_o, split by the link state of the cycle they show in."""

    def __init__(self, tb, port):
        self.dut = tb.dut
        self.prefix = f"p{port}_"
        self.while_down = 0
        self.while_up = 0
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        if not int(getattr(self.dut, self.prefix + "fc_release_posted_valid").value):
            return
        hdr = int(getattr(self.dut, self.prefix + "fc_release_posted_hdr").value)
        if int(getattr(self.dut, self.prefix + "link_up").value):
            self.while_up += hdr
        else:
            self.while_down += hdr


async def _send_within_credits(tb, port, releases, up_before, base, first=0, limit=100):
    """Device writes one at a time, each once the one before it was taken. The first one past
    the posted headers advertised at link up plus the releases reported since is an
    overflow."""
    link = tb.links[port]
    granted = link.advert["posted_hdr"]
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    for index in range(first, limit):
        if not await wait_for(tb, lambda: not link.rx_beats and link.rx_current is None, 2000,
                              f"write {index - 1} of the new link taken"):
            tb.log.info(f"write {index - 1} not taken, {releases.while_up - up_before} posted "
                        f"releases since the link came up, rx_ready "
                        f"{int(link.sig['rx_ready'].value)}")
            return False
        allowed = granted + releases.while_up - up_before
        sent = injector.memory_write(base + 0x40 * index, pattern(base, 64),
                                     requester_id=_requester(tb, port))
        if index >= allowed:
            tb.log.info(f"write {index} is past the {allowed} posted headers the partner was "
                        f"given")
            sent.kind = "overflow"
            return True
    tb.model.error("no write of the new link went past its posted credits")
    return False


async def _start_uncontained(dut, port):
    """The testbench with LINK_DOWN masked on the port, so a link cycle leaves it running."""
    tb = await _start(dut)
    await tb.write_register(error_register(port, ERR_MASK), 1 << KIND["LINK_DOWN"].code)
    return tb


async def _uncontained_link_cycle(tb, port, expected, down_cycles=60):
    """Take the link down and up again on a port started with _start_uncontained, and check
    the fields of fc_advert_o in expected as the port fixed them at the rise. Returns the
    cycle of the fall and the cycle by which the new link's InitFC was sent."""
    link = tb.links[port]
    link_down(tb, port)
    await ClockCycles(tb.dut.clk, down_cycles)
    link_up(tb, port)
    await wait_for(tb, lambda: link.port_up, 200, "link up")
    await wait_for(tb, lambda: not link.pending_updates, 100, "InitFC of the new link")
    for field, value in expected.items():
        if link.advert[field] != value:
            tb.model.error(f"fc_advert {field} {link.advert[field]} at link up, expected "
                           f"{value}")
    return link.ledger.fall, tb.cycle


@cocotb.test()
async def dma_link_cycle_credits(dut):
    """Device writes wait in the port with AW held when the link goes down. After the release
    the partner starts afresh from the advertisement while host memory takes no write, so
    every write inside the posted headers advertised at link up plus the releases reported
    since is taken without a stall, and the first one past them is an RX_OVERFLOW."""
    tb = await _start(dut)
    port = 0
    aw = tb.memory.write_if.aw_channel
    hold(aw)
    link = tb.links[port]
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    releases = ReleaseCounter(tb, port)

    def taken():
        return not link.rx_beats and link.rx_current is None

    # Writes of the old link
    for index in range(12):
        injector.memory_write(0x8000 + 0x40 * index, pattern(0x8000, 64),
                              requester_id=_requester(tb, port))
    await wait_for(tb, taken, 2000, "writes of the old link taken")
    await ClockCycles(dut.clk, 50)
    up_before = releases.while_up
    link_down(tb, port)
    await wait_contained(tb, port)

    # The write on AXI must finish before the release, and host memory stops again at link up
    resume(aw)
    await request_release(tb, port)
    await wait_for(tb, lambda: link.link_up, 20000, "link up after the release")
    hold(aw)
    await wait_released(tb, port)
    tb.log.info(f"old link: {releases.while_down} posted releases while down, "
                f"{releases.while_up - up_before} after the link came up, advertisement "
                f"{link.advert}")
    if releases.while_up != up_before:
        tb.model.error(f"{releases.while_up - up_before} posted releases of the old link "
                       f"reported after the link came up, with every old write gone before "
                       f"the release")
    if link.advert["posted_hdr"] != POSTED_HEADERS:
        tb.model.error(f"{link.advert['posted_hdr']} posted headers advertised after the "
                       f"release, expected all {POSTED_HEADERS}")

    # Writes of the new link, each sent only once the one before it was taken
    await _send_within_credits(tb, port, releases, up_before, 0x9000)
    await wait_contained(tb, port)
    resume(aw)
    await _finish(tb)


@cocotb.test()
async def dma_link_cycle_uncontained(dut):
    """LINK_DOWN masked, so the link goes down and comes back without containment while 12
    device writes wait with AW held. The new link's advertisement leaves out what they hold,
    so the new partner sends its whole advertisement at once and is never held by rx_ready_o.
    Once host memory takes writes, the old writes are reported with the new ones, and the
    first write past the new link's credits is an RX_OVERFLOW."""
    port = 0
    tb = await _start_uncontained(dut, port)
    aw = tb.memory.write_if.aw_channel
    hold(aw)
    link = tb.links[port]
    watch = ReceiveWatch(tb, port)
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    releases = ReleaseCounter(tb, port)
    for index in range(12):
        injector.memory_write(0x8000 + 0x40 * index, pattern(0x8000, 64),
                              requester_id=_requester(tb, port))
    await wait_for(tb, lambda: not link.rx_beats and link.rx_current is None, 2000,
                   "writes of the old link taken")
    await ClockCycles(dut.clk, 50)
    up_before = releases.while_up

    # The writes that the DMA master took before AW was held were reported before the fall.
    # Nothing leaves with AW held, so the advertisement is short by the rest.
    held = 12 - up_before
    _, rise = await _uncontained_link_cycle(
        tb, port, {"posted_hdr": POSTED_HEADERS - held,
                   "posted_data": POSTED_DATA_CREDITS - held * 4}, down_cycles=40)
    await ClockCycles(dut.clk, 40)

    # The whole advertisement at once while the old writes still wait
    granted = link.advert["posted_hdr"]
    for index in range(granted):
        injector.memory_write(0x9000 + 0x40 * index, pattern(0x9000, 64),
                              requester_id=_requester(tb, port))
    await wait_for(tb, lambda: not link.rx_beats and link.rx_current is None, 1500,
                   "the new link's writes taken")
    await ClockCycles(dut.clk, 200)
    if tb.followers[port].rises:
        tb.model.error(f"link_disable_o rose at {tb.followers[port].rises} with the new link "
                       f"inside its credits")
    if releases.while_up != up_before:
        tb.model.error(f"{releases.while_up - up_before} posted releases reported while no "
                       f"write could leave")
    stalls = watch.stalls_since(rise)
    if stalls:
        tb.model.error(f"rx_ready_o low in {len(stalls)} cycles for the new link's writes, "
                       f"first at {stalls[0]}")
    tb.log.info(f"{link.rx_tlp_count} TLPs taken, {granted} of the new link, with the old "
                f"writes queued")

    # Host memory takes every write, old ones included in the reports, then holds AW again
    resume(aw)
    await wait_for(tb, lambda: releases.while_up - up_before == held + granted, 5000,
                   "releases of the old and new writes reported")
    await ClockCycles(dut.clk, 400)
    hold(aw)
    await ClockCycles(dut.clk, 200)
    sent_before = granted + releases.while_up - up_before
    tb.log.info(f"{releases.while_up - up_before} posted releases since the link came up")
    if await _send_within_credits(tb, port, releases, up_before, 0x40000, first=granted,
                                  limit=sent_before + 10):
        await wait_contained(tb, port)
    resume(aw)
    await _finish(tb)


# Interface, Device writes: a posted request never waits behind a non-posted one, so with the
# receive stream free a device write reaches AW within the inbound pipeline's few tens of
# cycles. The bound leaves room for the DMA master's AW arbitration.
WRITE_TO_AW = 300


class AwWatch:
    """Cycle and address of every AW handshake on the DMA master, and of every AR."""

    def __init__(self, tb):
        self.dut = tb.dut
        self.aw = []
        self.ar = []
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        dut = self.dut
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            self.aw.append((cycle, int(dut.m_axi_awaddr.value)))
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            self.ar.append((cycle, int(dut.m_axi_araddr.value)))


def _check_reads(tb, catcher, requests):
    """Completer rules and data of the device reads, at RCB 64 and the port's MPS in the
    model."""
    mps = max_payload_bytes(tb.model.ports[catcher.port])
    for request in requests:
        for problem in split_problems(request, catcher.by_tag.get(request.tag, []), 64, mps,
                                      pattern_byte):
            tb.model.error(f"port {catcher.port} device read at {request.address:#x}: {problem}")


@cocotb.test()
async def dma_link_cycle_reads_held(dut):
    """LINK_DOWN masked and host memory holding AR, 24 one-DW device reads wait in the port
    when the link goes down for 60 cycles. The new link's non-posted advertisement leaves
    them out, so the new partner sends exactly the reads it allows and then a write without a
    stall on rx_ready_o, and the write reaches AW while the reads still wait for AR. Every read
    is answered with memory's data once AR is taken."""
    port = 0
    tb = await _start_uncontained(dut, port)
    link = tb.links[port]
    catcher = CompletionCatcher(port)
    link.listeners.append(catcher)
    watch = ReceiveWatch(tb, port, release="nonposted")
    axi = AwWatch(tb)
    ar_channel = tb.memory.read_if.ar_channel
    hold(ar_channel)
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    requester = _requester(tb, port)

    # Reads of the old link
    old = 24
    requests = [injector.memory_read(0x10000 + 0x40 * index, 4, requester_id=requester,
                                     tag=index).tlp for index in range(old)]
    await wait_for(tb, lambda: len(watch.sops) >= old, 2000, "reads of the old link taken")
    await wait_for(tb, lambda: int(dut.m_axi_arvalid.value), 2000, "a device read on AR")
    await ClockCycles(dut.clk, 50)

    # Reads that the DMA master took before AR was held were reported before the fall.
    # Nothing leaves with AR held, so the advertisement is short by the rest.
    held = old - watch.reports(0, 1)
    fall, rise = await _uncontained_link_cycle(
        tb, port, {"nonposted_hdr": NONPOSTED_HEADERS - held})
    if watch.reports(fall, 1) or watch.reports(fall, 0):
        tb.model.error("non-posted releases reported while AR was held")

    # The new partner's reads, as many as it was given, and a write behind them
    granted, _ = link.rx_room(FC_NONPOSTED)
    tb.log.info(f"link down at {fall}, up at {rise}, advertisement {link.advert}, "
                f"{granted} reads granted")
    first = len(watch.sops)
    for index in range(granted):
        requests.append(injector.memory_read(0x20000 + 0x40 * index, 4, requester_id=requester,
                                             tag=64 + index).tlp)
    write_address = 0x30000
    injector.memory_write(write_address, b"\x5A\xA5\x3C\xC3", requester_id=requester)
    if not await wait_for(tb, lambda: len(watch.sops) >= first + granted + 1, 500,
                          "the new link's reads and write taken"):
        tb.log.info(f"{len(watch.sops) - first} TLPs of the new link taken, rx_ready "
                    f"{int(link.sig['rx_ready'].value)}")
    else:
        taken = watch.sops[first + granted][0]
        await wait_for(tb, lambda: any(address == write_address for _, address in axi.aw),
                       WRITE_TO_AW, "AW of the new link's write with AR held")
        aw_cycles = [cycle for cycle, address in axi.aw if address == write_address]
        if aw_cycles:
            tb.log.info(f"write taken at {taken}, its AW at {aw_cycles[0]}")
    stalls = watch.stalls_since(rise)
    if stalls:
        tb.model.error(f"rx_ready_o low in {len(stalls)} cycles for the new link's TLPs, "
                       f"first at {stalls[0]}")
    if axi.ar:
        tb.model.error(f"AR taken at {axi.ar[0][0]} while host memory held it")
    if tb.followers[port].rises:
        tb.model.error(f"link_disable_o rose at {tb.followers[port].rises}")

    # Host memory takes AR, and every read is answered
    resume(ar_channel)
    await wait_for(tb, lambda: all(request.tag in catcher.by_tag for request in requests),
                   5000, "a completion for every device read")
    _check_reads(tb, catcher, requests)
    await wait_for(tb, lambda: tb.memory.read(write_address, 4) == b"\x5A\xA5\x3C\xC3",
                   2000, "the device write in memory")
    await _finish(tb)


@cocotb.test()
async def dma_link_cycle_writes_held(dut):
    """LINK_DOWN masked and host memory holding AW, 24 device writes of 64 bytes wait in the
    port when the link goes down for 60 cycles. The new partner sends its whole posted
    advertisement and then a read, none of which overflows or meets a low rx_ready_o. Once
    host memory takes AW every write lands and the read returns memory's data."""
    port = 0
    tb = await _start_uncontained(dut, port)
    link = tb.links[port]
    catcher = CompletionCatcher(port)
    link.listeners.append(catcher)
    watch = ReceiveWatch(tb, port)
    aw = tb.memory.write_if.aw_channel
    hold(aw)
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    requester = _requester(tb, port)
    expected = {}

    def write(address, salt):
        data = pattern(address ^ salt, 64)
        expected[address] = data
        injector.memory_write(address, data, requester_id=requester)

    # Writes of the old link
    old = 24
    for index in range(old):
        write(0x40000 + 0x40 * index, 0x11)
    await wait_for(tb, lambda: len(watch.sops) >= old, 2000, "writes of the old link taken")
    await ClockCycles(dut.clk, 50)
    held = old - watch.reports(0, 1)
    fall, rise = await _uncontained_link_cycle(
        tb, port, {"posted_hdr": POSTED_HEADERS - held,
                   "posted_data": POSTED_DATA_CREDITS - 4 * held})

    # The whole posted advertisement, then a read
    granted, data_room = link.rx_room(FC_POSTED)
    first = len(watch.sops)
    for index in range(min(granted, data_room // 4)):
        write(0x50000 + 0x40 * index, 0x22)
    sent = min(granted, data_room // 4)
    request = injector.memory_read(0x60000, 4, requester_id=requester, tag=5).tlp
    await wait_for(tb, lambda: len(watch.sops) >= first + sent + 1, 1000,
                   "the new link's writes and read taken")
    await ClockCycles(dut.clk, 200)
    stalls = watch.stalls_since(rise)
    if stalls:
        tb.model.error(f"rx_ready_o low in {len(stalls)} cycles for the new link's TLPs, "
                       f"first at {stalls[0]}")
    if tb.followers[port].rises:
        tb.model.error(f"link_disable_o rose at {tb.followers[port].rises}")
    tb.log.info(f"link down at {fall}, up at {rise}, advertisement {link.advert}, {sent} "
                f"writes and a read of the new link taken")

    # Host memory takes AW, every write lands and the read is answered
    resume(aw)
    await wait_for(tb, lambda: request.tag in catcher.by_tag, 5000, "the read's completion")
    _check_reads(tb, catcher, [request])
    await _finish(tb)
    for address, data in expected.items():
        if tb.memory.read(address, 64) != data:
            raise AssertionError(f"device write at {address:#x} not in memory")


class DisableLow:
    """Cycles in which one port drives link_disable_o low, and every cycle sampled."""

    def __init__(self, tb, port):
        self.signal = tb.links[port].sig["link_disable"]
        self.sampled = []
        self.cycles = []

    def step(self, cycle):
        self.sampled.append(cycle)
        if not int(self.signal.value):
            self.cycles.append(cycle)


async def _held_link_cycle(tb, port, cycles, held):
    """Take the link down and let the partner ask for it again 3 cycles later. Over the next
    `cycles` cycles link_disable_o must hold the link down without containing the port.
    Returns the cycle of the fall."""
    link = tb.links[port]
    low = DisableLow(tb, port)
    link_down(tb, port)
    fall = tb.cycle
    await ClockCycles(tb.dut.clk, 3)
    link_up(tb, port)
    tb.clock.samplers.append(low.step)
    await ClockCycles(tb.dut.clk, cycles)
    if link.port_up:
        tb.model.error(f"link up with {held}")
    if tb.model.containment.episodes[port]:
        tb.model.error("the credit hold contained the port")
    await tb.read_register(error_register(port, CONTAIN_STATUS))

    # The sampler stays on past the window, because the cycle counter and this coroutine wake
    # on an edge in no fixed order
    tb.clock.samplers.remove(low.step)
    window = range(fall + 4, fall + 4 + cycles)
    sampled = [cycle for cycle in low.sampled if cycle in window]
    if len(sampled) != cycles:
        tb.model.error(f"link_disable_o sampled in {len(sampled)} of the {cycles} cycles after "
                       f"the partner asked for the link")
    down_low = [cycle for cycle in low.cycles if cycle in window]
    if down_low:
        tb.model.error(f"link_disable_o low in {len(down_low)} cycles with {held}, first at "
                       f"{down_low[0]}")
    return fall


@cocotb.test()
async def dma_link_cycle_credit_hold(dut):
    """LINK_DOWN masked, MPS 512 and host memory holding AW, device writes of 128 bytes fill
    the posted credits before the link goes down. The queues' spare room covers the minimum,
    so the link comes up without a hold, advertising 1 posted header and 32 posted data
    credits, and the new partner's write within them is taken with rx_ready_o high. Two such
    link cycles leave 549 posted data credits held, and at the next fall link_disable_o must
    hold the link down, without containing the port, until host memory takes a write."""
    port = 0
    tb = await _start_uncontained(dut, port)
    await _set_mps(tb, port, 512)
    link = tb.links[port]
    follower = tb.followers[port]
    watch = ReceiveWatch(tb, port)
    aw = tb.memory.write_if.aw_channel
    hold(aw)
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    expected = {}

    def write(length):
        address = 0x40000 + 0x200 * len(expected)
        expected[address] = pattern(address, length)
        injector.memory_write(address, expected[address], requester_id=_requester(tb, port))

    # The DMA master takes a few writes before AW stops it, so the device keeps sending
    # until its posted credits are used up
    while len(expected) < 2 * POSTED_HEADERS:
        await wait_for(tb, lambda: len(watch.sops) >= len(expected), 2000, "old writes taken")
        await ClockCycles(dut.clk, 20)
        headers, data = link.rx_room(FC_POSTED)
        if headers < 1 or data < 8:
            break
        write(128)
    held = {"posted_hdr": len(expected) - watch.reports(0, 1)}
    held["posted_data"] = 8 * held["posted_hdr"]
    tb.log.info(f"{len(expected)} writes sent, {held} held")

    # Two link cycles at the minimum advertisement, each with one new write inside it
    for length in (512, 80):
        fall, rise = await _uncontained_link_cycle(
            tb, port, {field: max(MINIMUM[field], ADVERTISEMENT[field] - value)
                       for field, value in held.items()})
        first = len(watch.sops)
        write(length)
        await wait_for(tb, lambda: len(watch.sops) > first, 500, "the new link's write taken")
        await ClockCycles(dut.clk, 50)
        stalls = watch.stalls_since(rise)
        if stalls:
            tb.model.error(f"rx_ready_o low in {len(stalls)} cycles for the new link's write, "
                           f"first at {stalls[0]}")
        held["posted_hdr"] += 1
        held["posted_data"] += length // 16
        tb.log.info(f"link down at {fall}, up at {rise}, advertisement {link.advert}")
    if follower.rises:
        tb.model.error(f"link_disable_o rose at {follower.rises} with the held credits within "
                       f"the limits")

    # Past the posted data limit the link is held down, though the partner wants it up
    fall = await _held_link_cycle(tb, port, 300, f"{held} held")

    # Host memory takes the writes, the hold ends and the link comes up
    resume(aw)
    await wait_for(tb, lambda: link.port_up, 5000, "link up after the hold")
    tb.log.info(f"link down at {fall}, link_disable_o rose at {follower.rises} and fell at "
                f"{follower.falls}, advertisement {link.advert} at link up")
    await _finish(tb)
    for address, data in expected.items():
        if tb.memory.read(address, len(data)) != data:
            raise AssertionError(f"device write at {address:#x} not in memory")


# Cycles host memory keeps AR held once the link is held down, about six completion timeouts
# of the tests' setting, and the cycles allowed for the hold to end once AR moves again. The
# specification gives no bound for either, so the second only tells a hang from a slow end.
READ_HOLD_CYCLES = 20000
READ_HOLD_END_LIMIT = 20000
READ_HOLD_BYTES = 4096


@cocotb.test()
async def dma_link_cycle_credit_hold_reads(dut):
    """LINK_DOWN masked and host memory holding AR, the device below port 0 sends 4 KiB reads
    up to its non-posted credits on each link, and the link goes down and up again while they
    wait. The new links get the table less the held reads, but at least one header, so the
    held reads grow by one per link until they pass the hold limit of 35 non-posted headers.
    From that fall link_disable_o must stay high for as long as AR is held, with no
    containment, because the specification bounds neither the hold nor host memory. Once
    host memory takes AR again the hold must end, the link come up, every read be answered
    with memory's data and new requests be served."""
    tb = await _start(dut)
    port = 0
    await tb.write_register(error_register(port, ERR_MASK), 1 << KIND["LINK_DOWN"].code)
    link = tb.links[port]
    catcher = CompletionCatcher(port)
    link.listeners.append(catcher)
    watch = ReceiveWatch(tb, port, release="nonposted")
    ar_channel = tb.memory.read_if.ar_channel
    hold(ar_channel)
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    requester = _requester(tb, port)
    requests = []
    limit = HOLD_LIMIT["nonposted_hdr"]

    # Reads up to the credits of each link, then a link cycle, until the held reads pass
    # the limit
    held = 0
    for link_number in range(12):
        granted, _ = link.rx_room(FC_NONPOSTED)
        for _ in range(granted):
            index = len(requests)
            requests.append(injector.memory_read(0x10000 + READ_HOLD_BYTES * index,
                                                 READ_HOLD_BYTES, requester_id=requester,
                                                 tag=index).tlp)
        await wait_for(tb, lambda: len(watch.sops) >= len(requests), 2000,
                       f"reads of link {link_number} taken")
        await ClockCycles(dut.clk, 50)
        held = len(requests) - watch.reports(0, 1)
        tb.log.info(f"link {link_number}: {granted} reads sent, {held} held")
        if held > limit:
            break
        expected = max(MINIMUM["nonposted_hdr"], NONPOSTED_HEADERS - held)
        await _uncontained_link_cycle(tb, port, {"nonposted_hdr": expected})
    if held <= limit:
        raise AssertionError(f"only {held} reads held after 12 link cycles")
    if tb.followers[port].rises:
        tb.model.error(f"link_disable_o rose at {tb.followers[port].rises} before the held "
                       f"reads passed the limit")

    # The next fall is held for as long as host memory holds AR
    fall = await _held_link_cycle(tb, port, READ_HOLD_CYCLES, f"{held} reads and AR held")

    # Host memory takes AR, the hold ends and the reads are answered
    resumed = tb.cycle
    resume(ar_channel)
    await wait_for(tb, lambda: link.port_up, READ_HOLD_END_LIMIT, "link up after the hold")
    falls = tb.followers[port].falls
    target_line(tb, "dma_link_cycle_credit_hold_reads",
                f"link_disable_o high for {falls[-1] - fall if falls else None} cycles from the "
                f"fall, link up {tb.cycle - resumed} cycles after AR resumed",
                "no bound in the specification")
    def answered(tag):
        return any(int(cpl.status) or cpl.byte_count == len(cpl.data)
                   for cpl in catcher.by_tag.get(tag, []))

    await wait_for(tb, lambda: all(answered(request.tag) for request in requests), 40000,
                   "the last completion of every device read")
    _check_reads(tb, catcher, requests)

    # Traffic of the new link
    write_address = 0xF0000
    injector.memory_write(write_address, b"\x5A\xA5\x3C\xC3", requester_id=requester)
    late = injector.memory_read(0xF1000, 64, requester_id=requester, tag=200).tlp
    await wait_for(tb, lambda: late.tag in catcher.by_tag, 5000, "the new link's read")
    _check_reads(tb, catcher, [late])
    await wait_for(tb, lambda: tb.memory.read(write_address, 4) == b"\x5A\xA5\x3C\xC3",
                   2000, "the new link's write in memory")
    await _finish(tb)


# Interface, Containment: the credit manager reports two cycles after the sop beat of an
# overflowing TLP, and link_disable_o rises three cycles after the report
OVERFLOW_TO_DISABLE = 5


@cocotb.test()
async def rx_overflow_after_link_cycle(dut):
    """Twelve device writes wait in port 0 with AW held when the link drops. RELEASE is
    written, and the port must stay contained while host memory holds the write on AW. The
    writes then drain while the link is down and the port is released, and the link comes
    back with AW held again. The partner may send the 64 posted credits of the new link plus
    those the port releases after link up, and the next TLP is a receive overflow."""
    tb = await _start(dut)
    port = 0
    link = tb.links[port]
    follower = tb.followers[port]
    watch = ReceiveWatch(tb, port)
    aw = tb.memory.write_if.aw_channel
    hold(aw)
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)

    # Twelve writes waiting in the port
    for index in range(12):
        injector.memory_write(0x8000 + 0x40 * index, pattern(0x8000, 64),
                              requester_id=_requester(tb, port))
    await wait_for(tb, lambda: len(watch.sops) >= 12, 2000, "twelve device writes taken")
    await ClockCycles(dut.clk, 100)
    held = 12 - watch.reports(0, 1)

    # Link down and RELEASE, held off by the write on AW for two clean passes of the walk
    follower.enabled = False
    fall = tb.cycle
    link_down(tb, port)
    await wait_for(tb, lambda: tb.model.containment.disable_seen[port], 100,
                   "link_disable_o after link down")
    await request_release(tb, port)
    await ClockCycles(dut.clk, 2 * tb.model.containment.walk_limit())
    if not int(dut.m_axi_awvalid.value):
        tb.model.error("no device write waits on AW at the end of the hold")
    if follower.falls:
        tb.model.error(f"released at cycle {follower.falls[0]} while a device write waited "
                       f"on AW")

    # The old writes drain with the link still down
    resume(aw)
    await wait_for(tb, lambda: follower.falls and not tb.dma.writes[port], 20000,
                   "release with the link down")
    await ClockCycles(dut.clk, 50)
    hold(aw)

    # Link up with fresh InitFC
    rise = tb.cycle + 1
    link_up(tb, port)
    await wait_for(tb, lambda: not link.pending_updates, 100, "InitFC of the new link")
    await ClockCycles(dut.clk, 20)
    tb.log.info(f"{held} writes held at link down, {watch.reports(fall, 0)} posted releases "
                f"with the link down and {watch.reports(rise, 1)} after it rose, released at "
                f"{follower.falls[-1]}, link up at {rise}")
    if watch.reports(rise, 1):
        tb.model.error(f"{watch.reports(rise, 1)} posted credits of TLPs received on the old "
                       f"link released after the link rose")

    # The new link's credits, then one more
    first = len(watch.sops)
    sent = 0
    overflow = None
    while overflow is None and sent < 200:
        if not await wait_for(tb, lambda: len(watch.sops) >= first + sent, 2000,
                              f"TLP {sent} of the new link taken"):
            raise AssertionError(f"TLP {sent} of the new link not taken, "
                                 f"{watch.reports(rise, 1)} posted credits released since the "
                                 f"link rose")
        granted = 64 + watch.reports(rise, 1)
        record = injector.memory_write(0x20000 + 0x40 * sent, pattern(0x20000, 64),
                                       requester_id=_requester(tb, port))
        sent += 1
        if sent > granted:
            record.kind = "overflow"
            overflow = sent
    await wait_for(tb, lambda: len(watch.sops) >= first + sent, 2000,
                   f"overflowing TLP {overflow} taken")
    await ClockCycles(dut.clk, 2 * OVERFLOW_TO_DISABLE)
    sop = watch.sops[first + sent - 1][0]
    rises = [cycle for cycle in follower.rises if cycle > rise]
    if not rises or rises[0] != sop + OVERFLOW_TO_DISABLE:
        raise AssertionError(f"TLP {overflow} of the new link, past its {overflow - 1} "
                             f"credits, taken at cycle {sop} and link_disable_o "
                             f"{f'rose at {rises[0]}' if rises else 'still low'}, expected at "
                             f"{sop + OVERFLOW_TO_DISABLE}")

    follower.enabled = True
    await wait_contained(tb, port)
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
    also with IDO alone, because the barrier sees no posted number per requester ID. A
    completion with RO set, with or without IDO, passes it."""
    tb = await _start(dut)
    port = 3
    device = tb.devices[port]
    device.latency = 400
    device.order = "fifo"
    watch = BChannelWatch(tb)
    b_channel = tb.memory.write_if.b_channel
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    original = device.complete
    for index, attr in enumerate((0, RO, IDO, RO | IDO)):
        b_channel.set_pause_generator(iter(lambda: True, False))

        def complete_with(tlp, fault, attr=attr):
            cpls = original(tlp, fault)
            for cpl in cpls:
                cpl.attr = attr
            return cpls

        device.complete = complete_with
        event = tb.read(address_in(port, 0x200 * (1 + index)), 2, arid=7)
        await wait_for(tb, lambda: tb.model.port_models[port].open, 2000, "host read issued")
        # The write comes from another function than the completer, so IDO could pass it
        injector.memory_write(0xA000 + 0x100 * index, pattern(0x20, 64),
                              requester_id=_requester(tb, port) | 1)
        await ClockCycles(dut.clk, 1500)
        answered = event.is_set()
        if answered and not attr & RO:
            tb.model.error(f"host read with completion attributes {attr} returned while the "
                           f"device write before its completion waited for B")
        if attr & RO and not answered:
            tb.model.error(f"host read with completion attributes {attr} waited for the "
                           f"device write")
        held_b = len(watch.cycles)
        resume(b_channel)
        await wait_events(tb, [event])
        await wait_for(tb, lambda: len(watch.cycles) > held_b, 5000, "B of the device write")
    device.complete = original
    await _finish(tb)


@cocotb.test()
async def dma_backpressure(dut):
    """Device reads and writes on every port with random backpressure on every DMA master
    channel and on the record stream. The 256-byte writes need MPS 256."""
    tb = await _start(dut)
    for port in range(tb.build.ports):
        await _set_mps(tb, port, 256)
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
            for problem in split_problems(request, catcher.by_tag.get(tag, []), 64, 256,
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


# The link needs 31.5 of the 34.1 GB/s that one 512-bit beat per cycle carries at 533 MHz,
# and narrower builds are held to the same share of their data path
LINK_SHARE = 31.5 / 34.1

# Credits the port advertises: 64 posted headers with 512 data credits, 32 non-posted headers
POSTED_HEADERS = 64
POSTED_DATA_CREDITS = 512
NONPOSTED_HEADERS = 32


class BeatCycles:
    """Cycles of every handshake on a valid/ready pair."""

    def __init__(self, tb, valid, ready):
        self.valid = valid
        self.ready = ready
        self.cycles = []
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        if int(self.valid.value) and int(self.ready.value):
            self.cycles.append(cycle)

    def steady_rate(self, start):
        """Beats per cycle over the middle half of the beats after index start."""
        beats = self.cycles[start:]
        if len(beats) < 8:
            return 0.0, 0
        first = beats[len(beats) // 4]
        last = beats[3 * len(beats) // 4]
        count = 3 * len(beats) // 4 - len(beats) // 4
        return count / max(1, last - first), last - first


async def _read_stream(tb, port, length, count, first_tag=0):
    """Device reads of one size back to back, as many as the NP credits allow."""
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    link = tb.links[port]
    sent = link.released[FC_NONPOSTED][0]
    base = sent
    for index in range(count):
        await wait_for(tb, lambda: sent - link.released[FC_NONPOSTED][0] < NONPOSTED_HEADERS,
                       20000, "non-posted credits")
        address = 0x10000 + (length * index) % 0x80000
        injector.memory_read(address, length, requester_id=_requester(tb, port),
                             tag=(first_tag + index) % 256)
        sent += 1
        await ClockCycles(tb.dut.clk, 1)
    return sent - base


async def _write_stream(tb, port, length, count):
    """Device writes of one size back to back, as many as the posted data credits allow."""
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    link = tb.links[port]
    credits = length // 16
    sent = link.released[FC_POSTED][1]
    for index in range(count):
        await wait_for(tb, lambda: sent + credits - link.released[FC_POSTED][1]
                       <= POSTED_DATA_CREDITS, 20000, "posted data credits")
        address = 0x80000 + (length * index) % 0x40000
        injector.memory_write(address, pattern(address ^ 0x33, length),
                              requester_id=_requester(tb, port))
        sent += credits
        await ClockCycles(tb.dut.clk, 1)


@cocotb.test()
async def dma_throughput(dut):
    """Device reads of 512 bytes and of 4 KB on one port with host memory answering at full
    rate must fill the link with completions, at MPS 512 and for 4 KB also at MPS 128. Device writes of MPS bytes are measured at MPS
    128, 256 and 512. Then every port reads and writes at once and every beat must move."""
    tb = await _start(dut)
    for port in range(tb.build.ports):
        await _set_mps(tb, port, 512)
    port = 0
    tx = BeatCycles(tb, getattr(dut, f"p{port}_tx_valid"), getattr(dut, f"p{port}_tx_ready"))
    w = BeatCycles(tb, dut.m_axi_wvalid, dut.m_axi_wready)
    missed = []
    for length, count, mps in ((512, 256, 512), (4096, 48, 512), (4096, 48, 128)):
        await _set_mps(tb, port, mps)
        start = len(tx.cycles)
        await _read_stream(tb, port, length, count)
        await wait_for(tb, lambda: len(tx.cycles) - start >= count * length
                       // tb.build.beat_bytes, 40000, f"completions of {length}-byte reads")
        rate, span = tx.steady_rate(start)
        name = f"dma_read_{length}" + ("" if mps == 512 else f"_mps{mps}")
        target_line(tb, name, f"{100 * rate:.1f}% of the cycles carry a completion beat over "
                    f"{span} cycles ({count} reads at MPS {mps}, {tb.build.data_bits}-bit "
                    f"build)", f">= {100 * LINK_SHARE:.1f}%")
        if rate < LINK_SHARE:
            missed.append(f"{name}: completion stream {100 * rate:.1f}% busy")
        await ClockCycles(dut.clk, 200)

    # Reads of one beat have no stated target, so their figure is printed beside the link rate
    start = len(tx.cycles)
    count = 512
    await _read_stream(tb, port, tb.build.beat_bytes, count)
    await wait_for(tb, lambda: len(tx.cycles) - start >= count, 40000,
                   "completions of one-beat reads")
    rate, span = tx.steady_rate(start)
    target_line(tb, f"dma_read_{tb.build.beat_bytes}", f"{100 * rate:.1f}% of the cycles carry "
                f"a completion beat over {span} cycles ({count} reads of one beat, "
                f"{tb.build.data_bits}-bit build)",
                f"no stated target, the link needs {100 * LINK_SHARE:.1f}%")
    await ClockCycles(dut.clk, 200)

    # Writes have no stated target, so their figure is printed beside the link rate
    count = 192
    for mps in (128, 256, 512):
        await _set_mps(tb, port, mps)
        start = len(w.cycles)
        await _write_stream(tb, port, mps, count)
        await wait_for(tb, lambda: len(w.cycles) - start >= count * mps // tb.build.beat_bytes,
                       40000, "W beats of the device writes")
        rate, span = w.steady_rate(start)
        target_line(tb, f"dma_write_{mps}", f"{100 * rate:.1f}% of the cycles carry a W beat "
                    f"over {span} cycles ({count} writes of {mps} bytes, "
                    f"{tb.build.data_bits}-bit build)",
                    f"no stated target, the link needs {100 * LINK_SHARE:.1f}%")
        for address in (0x80000, 0x80000 + mps * (count - 1)):
            if tb.memory.read(address, mps) != pattern(address ^ 0x33, mps):
                tb.model.error(f"device write at {address:#x} not in memory")
        await tb.wait_idle(limit=100000)
        await ClockCycles(dut.clk, 100)
    await _set_mps(tb, port, 512)

    # Every port at once
    r = BeatCycles(tb, dut.m_axi_rvalid, dut.m_axi_rready)
    written = len(w.cycles)
    tasks = []
    for each in range(tb.build.ports):
        tasks.append(cocotb.start_soon(_read_stream(tb, each, 512, 64, first_tag=100)))
        tasks.append(cocotb.start_soon(_write_stream(tb, each, 512, 64)))
    await wait_for(tb, lambda: all(task.done() for task in tasks), 200000, "device traffic")
    beats = tb.build.ports * 64 * 512 // tb.build.beat_bytes
    await wait_for(tb, lambda: len(r.cycles) >= beats and len(w.cycles) - written >= beats,
                   20000, "R and W beats of every port")
    for name, moved in (("R", len(r.cycles)), ("W", len(w.cycles) - written)):
        if moved != beats:
            tb.model.error(f"every port at once: {moved} {name} beats moved, {beats} expected")
    for problem in missed:
        tb.model.error(problem)
    await _finish(tb)


# One 512-bit master at 533 MHz carries 34.1 GB/s for all ports together, about 8.5 GB/s for
# each of four ports reading at once with equal weights. The checks allow 5% below the master's
# figure and 10% either side of a port's.
MASTER_GBPS = 34.1
MASTER_FLOOR = 0.95
PORT_SPREAD = 0.10


class RBeats:
    """Cycle and port (the port field of RID) of every R handshake on the DMA master."""

    def __init__(self, tb):
        self.dut = tb.dut
        self.shift = len(tb.dut.m_axi_rid) - PORT_BITS
        self.beats = []
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        if int(self.dut.m_axi_rvalid.value) and int(self.dut.m_axi_rready.value):
            self.beats.append((cycle, int(self.dut.m_axi_rid.value) >> self.shift))


@cocotb.test()
async def dma_throughput_four_ports(dut):
    """DR-25: four ports stream 4 KB device reads at once with equal DMA weights. Over the
    middle half of the R beats the master carries one beat in nearly every cycle, and each port
    gets a quarter of it."""
    tb = await _start(dut)
    ports = tb.build.ports
    for port in range(ports):
        await _set_mps(tb, port, 512)
    r = RBeats(tb)
    count = 48
    tasks = [cocotb.start_soon(_read_stream(tb, port, 4096, count, first_tag=32))
             for port in range(ports)]
    beats = ports * count * 4096 // tb.build.beat_bytes
    if not await wait_for(tb, lambda: all(task.done() for task in tasks)
                          and len(r.beats) >= beats, 4 * beats, "R beats of every port"):
        raise AssertionError(tb.model.errors[-1])

    window = r.beats[beats // 4:3 * beats // 4]
    span = window[-1][0] - window[0][0] + 1
    gbps = MASTER_GBPS * tb.build.data_bits / 512
    total = len(window) / span
    target_line(tb, "dma_read_four_ports", f"{gbps * total:.1f} GB/s on the master, "
                f"{100 * total:.1f}% of the cycles carry an R beat over {span} cycles "
                f"({ports} ports, {count} reads of 4 KB each)",
                f">= {MASTER_FLOOR * gbps:.1f} GB/s")
    if total < MASTER_FLOOR:
        tb.model.error(f"four ports at once: the master carries {gbps * total:.1f} GB/s")
    share = gbps / ports
    for port in range(ports):
        rate = gbps * sum(1 for _, owner in window if owner == port) / span
        target_line(tb, f"dma_read_four_ports_port{port}", f"{rate:.2f} GB/s",
                    f"{share * (1 - PORT_SPREAD):.2f} to {share * (1 + PORT_SPREAD):.2f} GB/s")
        if abs(rate - share) > PORT_SPREAD * share:
            tb.model.error(f"four ports at once: port {port} gets {rate:.2f} GB/s, "
                           f"{share:.2f} expected")
    await _finish(tb)


@cocotb.test()
async def dma_axi_error(dut):
    """SLVERR on an R beat in the middle of a device read: the completions before it leave with
    their data, the one that needs the beat becomes a CA without data carrying the bytes left,
    and nothing follows. A read that fails on its first beat, and a write whose B carries
    SLVERR, count DMA_AXI_ERROR once each, and device requests after them are served. DECERR
    ends a read with UR instead."""
    tb = await _start(dut)
    port = 0
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    failing = FaultyMemory(tb.memory, lambda address: 0xF0080 <= address < 0xF00C0)
    blocks = tb.model.containment.blocks[port]

    # MPS 128 cuts 0xF0040 to 0xF013F at 0xF0080 and 0xF0100, and the second cut needs the
    # failing beat
    injector.memory_read(0xF0040, 256, requester_id=_requester(tb, port), tag=21)
    await wait_for(tb, lambda: any(int(cpl.status) for cpl in catcher.by_tag.get(21, [])),
                   5000, "CA completion after the AXI error")
    await ClockCycles(dut.clk, 200)
    tb.model.containment.occur(port, "DMA_AXI_ERROR", tb.cycle)
    got = catcher.by_tag.get(21, [])
    shapes = [(int(cpl.status), len(cpl.data), cpl.byte_count, cpl.lower_address)
              for cpl in got]
    if shapes != [(0, 64, 256, 0x40), (4, 0, 192, 0x00)]:
        tb.model.error(f"completions of the read that met SLVERR {shapes}, expected "
                       f"[(0, 64, 256, 0x40), (4, 0, 192, 0x00)] as (status, bytes, Byte "
                       f"Count, Lower Address)")
    if got and bytes(got[0].data) != pattern(0xF0040, 64):
        tb.model.error("data before the AXI error differs from memory")
    if got and int(got[-1].completer_id) != tb.model.ports[port].requester_id:
        tb.model.error(f"CA completion carries completer ID {int(got[-1].completer_id):#06x}")
    await check_error_block(tb, [port])
    await clear_errors(tb, port)

    # A read whose first beat fails
    injector.memory_read(0xF0084, 40, requester_id=_requester(tb, port), tag=22)
    await wait_for(tb, lambda: 22 in catcher.by_tag, 5000, "CA completion of the second read")
    await ClockCycles(dut.clk, 200)
    tb.model.containment.occur(port, "DMA_AXI_ERROR", tb.cycle)
    shapes = [(int(cpl.status), len(cpl.data), cpl.byte_count, cpl.lower_address)
              for cpl in catcher.by_tag.get(22, [])]
    if shapes != [(4, 0, 40, 0x04)]:
        tb.model.error(f"completions of the read that failed at once {shapes}, expected "
                       f"[(4, 0, 40, 0x04)]")
    await check_error_block(tb, [port])
    await clear_errors(tb, port)

    # A write with SLVERR on B still counts as visible, so the read behind it is served
    injector.memory_write(0xF0090, pattern(0, 64), requester_id=_requester(tb, port))
    injector.memory_read(0xF0200, 64, requester_id=_requester(tb, port), tag=23)
    await wait_for(tb, lambda: 23 in catcher.by_tag, 5000, "read behind the failed write")
    await ClockCycles(dut.clk, 200)
    tb.model.containment.occur(port, "DMA_AXI_ERROR", tb.cycle)
    request = _read_template(0xF0200, 64, 23)
    for problem in split_problems(request, catcher.by_tag.get(23, []), 64, 128, pattern_byte):
        tb.model.error(f"read behind the failed write: {problem}")
    if failing.write_errors == 0:
        tb.model.error("the device write never reached the failing range")
    await check_error_block(tb, [port])
    await clear_errors(tb, port)

    # DECERR ends the read with UR instead of CA, and on B it counts like SLVERR
    failing.decode_error = True
    injector.memory_read(0xF0060, 96, requester_id=_requester(tb, port), tag=24)
    await wait_for(tb, lambda: any(int(cpl.status) for cpl in catcher.by_tag.get(24, [])),
                   5000, "UR completion after DECERR")
    await ClockCycles(dut.clk, 200)
    tb.model.containment.occur(port, "DMA_AXI_ERROR", tb.cycle)
    shapes = [(int(cpl.status), len(cpl.data), cpl.byte_count, cpl.lower_address)
              for cpl in catcher.by_tag.get(24, [])]
    if shapes != [(0, 32, 96, 0x60), (1, 0, 64, 0x00)]:
        tb.model.error(f"completions of the read that met DECERR {shapes}, expected "
                       f"[(0, 32, 96, 0x60), (1, 0, 64, 0x00)]")
    await check_error_block(tb, [port])
    await clear_errors(tb, port)
    injector.memory_write(0xF0080, pattern(0, 16), requester_id=_requester(tb, port))
    await ClockCycles(dut.clk, 300)
    tb.model.containment.occur(port, "DMA_AXI_ERROR", tb.cycle)
    tb.log.info(f"{failing.read_errors} R beats and {failing.write_errors} writes failed, "
                f"DMA_AXI_ERROR counted {blocks.counts[KIND['DMA_AXI_ERROR'].code]}")
    await _finish(tb)


@cocotb.test()
async def dma_reset_traffic(dut):
    """Reset while devices read and write on every port and the host reads, then a host read
    and a device write in the first cycle after reset."""
    tb = await _start(dut)

    # Host memory holds AR, so the DMA master still has reads open when the reset comes. B is
    # left free, because a device read waits for the B of every earlier device write.
    ar_channel = tb.memory.read_if.ar_channel
    hold(ar_channel)
    for port in range(tb.build.ports):
        injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        for index in range(8):
            injector.memory_write(0x30000 * (port + 1) + 0x100 * index, pattern(index, 128),
                                  requester_id=_requester(tb, port))
            injector.memory_read(0x30000 * (port + 1) + 0x100 * index, 128,
                                 requester_id=_requester(tb, port), tag=index)
    await wait_for(tb, lambda: int(dut.m_axi_arvalid.value), 2000,
                   "a device read waiting on AR")
    for port in range(tb.build.ports):
        tb.read(address_in(port, 0x1000), 4, arid=port)
    await ClockCycles(dut.clk, 8)
    if not int(dut.m_axi_arvalid.value):
        tb.model.error("the DMA master withdrew its AR before the reset")
    tb.scoreboard.enabled = False
    tb.monitor.enabled = False
    for device in tb.devices:
        reset_device(device)
    await tb.reset()
    resume(ar_channel)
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


async def _open_msi_window(tb, base, limit):
    """Enable the MSI window next to the DMA window and check the registers read back."""
    writes = [(DMA_CTRL, DMA_ENABLE | MSI_ENABLE)] + window_writes(MSI_WINDOW, base, limit)
    for address, value in writes:
        if await tb.write_register(address, value):
            tb.model.error(f"APB write {address:#05x}: PSLVERR")
    reads = [(DMA_CTRL, DMA_ENABLE | MSI_ENABLE)] + window_reads(MSI_WINDOW, base, limit)
    for address, value in reads:
        seen = await tb.read_register(address)
        if seen != value:
            tb.model.error(f"APB read {address:#05x}: {seen:#010x}, expected {value:#010x}")


def _msi(injector, address, data, requester, extra=b""):
    return injector.memory_write(address, struct.pack("<L", data) + extra,
                                 requester_id=requester)


class PortBWatch:
    """Cycles of the B handshakes of one port's device writes."""

    def __init__(self, tb, port):
        self.dut = tb.dut
        self.port = port
        self.shift = len(tb.dut.m_axi_bid) - 3
        self.cycles = []
        self.ar_cycles = []
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        dut = self.dut
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) \
                and int(dut.m_axi_bid.value) >> self.shift == self.port:
            self.cycles.append(cycle)
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) \
                and int(dut.m_axi_arid.value) >> self.shift == self.port:
            self.ar_cycles.append(cycle)


def _check_inbound_records(tb, records, kinds):
    for problem in records.problems(tb.irq.records, kinds):
        tb.model.error(problem)


@cocotb.test()
async def msi_after_dma_write(dut):
    """A burst of device writes and then an MSI from the same device: with B held no record
    leaves, and the IRQ_MSI record leaves only after the B of every earlier write. The MSI
    writes no memory, and a read in the MSI window gets UR."""
    tb = await _start(dut)
    tb.model.containment.accept_completions = False
    await _open_msi_window(tb, MSI_BASE_32, MSI_BASE_32 + 0xFFF)
    port = 1
    requester = _requester(tb, port)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    watch = PortBWatch(tb, port)
    records = InboundRecords()
    b_channel = tb.memory.write_if.b_channel
    hold(b_channel)
    for index in range(8):
        address = 0x60000 + 0x80 * index
        injector.memory_write(address, pattern(address ^ 0x77, 128), requester_id=requester)
    _msi(injector, MSI_BASE_32 + 0x40, 0x4D53_0001, requester)
    records.expect(port, IRQ_MSI, requester, MSI_BASE_32 + 0x40, 0x4D53_0001)
    await ClockCycles(dut.clk, 1500)
    if tb.irq.of_kind(IRQ_MSI):
        tb.model.error(f"IRQ_MSI record at cycle {tb.irq.of_kind(IRQ_MSI)[0][0]} while the B "
                       f"of the writes before it is held")
    resume(b_channel)
    await wait_for(tb, lambda: tb.irq.of_kind(IRQ_MSI), 5000, "IRQ_MSI record after the Bs")
    msi = tb.irq.of_kind(IRQ_MSI)
    if len(watch.cycles) < 8:
        tb.model.error(f"{len(watch.cycles)} B responses for 8 device writes")
    elif msi and msi[0][0] <= watch.cycles[7]:
        tb.model.error(f"IRQ_MSI record at cycle {msi[0][0]}, B of the last write before it "
                       f"at {watch.cycles[7]}")
    for index in range(8):
        address = 0x60000 + 0x80 * index
        if tb.memory.read(address, 128) != pattern(address ^ 0x77, 128):
            tb.model.error(f"device write {index} not in memory")
    alias = MSI_BASE_32 % MEMORY_SIZE
    if tb.memory.read(alias, 0x100) != pattern(alias, 0x100):
        tb.model.error("the MSI write reached host memory")

    # With the stream free, MSI after MSI
    for index in range(4):
        _msi(injector, MSI_BASE_32 + 4 * index, 0x100 + index, requester)
        records.expect(port, IRQ_MSI, requester, MSI_BASE_32 + 4 * index, 0x100 + index)
    await ClockCycles(dut.clk, 400)

    # A read in the MSI window is unsupported, with the first completion's Byte Count and
    # Lower Address
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector.memory_read(MSI_BASE_32 + 0x12, 9, requester_id=requester, tag=40,
                         kind="request")
    await ClockCycles(dut.clk, 400)
    shapes = [(int(cpl.status), len(cpl.data), cpl.byte_count, cpl.lower_address)
              for cpl in catcher.by_tag.get(40, [])]
    if shapes != [(1, 0, 9, 0x12)]:
        tb.model.error(f"read in the MSI window answered with {shapes}, expected one UR Cpl "
                       f"with Byte Count 9 and Lower Address 0x12")
    await check_error_block(tb, [port])
    await clear_errors(tb, port)

    # With MSI_ENABLE clear the window does not decode, so the write goes to memory
    if await tb.write_register(DMA_CTRL, DMA_ENABLE):
        tb.model.error("APB write of DMA_CTRL: PSLVERR")
    _msi(injector, MSI_BASE_32 + 0x80, 0x600D_F00D, requester)
    await ClockCycles(dut.clk, 400)
    if tb.memory.read(alias + 0x80, 4) != struct.pack("<L", 0x600D_F00D):
        tb.model.error("a write in the disabled MSI window did not reach memory")
    _check_inbound_records(tb, records, {IRQ_MSI})
    await _finish(tb)


@cocotb.test()
async def dma_window(dut):
    """The DMA window set to 0x40000 to 0x7FFFF: device writes and reads inside it reach host
    memory, those outside are dropped or answered with UR and count UNSUPPORTED_REQ, and with
    DMA_ENABLE clear every device memory request is unsupported."""
    tb = await _start(dut)
    port = 2
    requester, catcher, injector = await _narrow_dma_window(tb, port)
    for address, value in window_reads(DMA_WINDOW, 0x40000, 0x7F000):
        seen = await tb.read_register(address)
        if seen != value:
            tb.model.error(f"APB read {address:#05x}: {seen:#010x}, expected {value:#010x}")

    # Inside: the last page of the window, served
    tb.model.containment.accept_completions = True
    injector.memory_write(0x7FFC0, bytes([0x42]) * 64, requester_id=requester)
    injector.memory_read(0x7FF00, 64, requester_id=requester, tag=1)
    await wait_for(tb, lambda: 1 in catcher.by_tag, 3000, "read inside the window")
    await ClockCycles(dut.clk, 300)
    tb.model.containment.accept_completions = False
    for problem in split_problems(_read_template(0x7FF00, 64, 1), catcher.by_tag.get(1, []),
                                  64, 128, pattern_byte):
        tb.model.error(f"read inside the window: {problem}")
    if tb.memory.read(0x7FFC0, 64) != bytes([0x42]) * 64:
        tb.model.error("write inside the window not in memory")

    # Outside on both sides
    for tag, address in ((2, 0x3FFC0), (3, 0x80000)):
        injector.memory_write(address, bytes([0x24]) * 64, requester_id=requester,
                              kind="request")
        await ClockCycles(dut.clk, 64)
        injector.memory_read(address, 16, requester_id=requester, tag=tag, kind="request")
        await wait_for(tb, lambda: tag in catcher.by_tag, 3000, f"UR for {address:#x}")
        shapes = [(int(cpl.status), len(cpl.data), cpl.byte_count, cpl.lower_address)
                  for cpl in catcher.by_tag.get(tag, [])]
        if shapes != [(1, 0, 16, address & 0x7F)]:
            tb.model.error(f"read outside the window at {address:#x} answered with {shapes}")
        await ClockCycles(dut.clk, 64)
        await check_error_block(tb, [port])
        await clear_errors(tb, port)
        if tb.memory.read(address, 64) != pattern(address, 64):
            tb.model.error(f"write outside the window at {address:#x} changed memory")

    # DMA_ENABLE clear
    if await tb.write_register(DMA_CTRL, 0):
        tb.model.error("APB write of DMA_CTRL: PSLVERR")
    injector.memory_read(0x40000, 16, requester_id=requester, tag=4, kind="request")
    await wait_for(tb, lambda: 4 in catcher.by_tag, 3000, "UR with DMA_ENABLE clear")
    await ClockCycles(dut.clk, 64)
    await check_error_block(tb, [port])

    # Back to the reset window
    if await tb.write_register(DMA_CTRL, DMA_ENABLE):
        tb.model.error("APB write of DMA_CTRL: PSLVERR")
    for address, value in window_writes(DMA_WINDOW, 0, 0xFFFF_FFFF_FFFF_F000):
        await tb.write_register(address, value)
    await _finish(tb)


@cocotb.test()
async def msix_records(dut):
    """MSI-X writes from three functions below every port, MWr64 into a window above 4 GiB,
    interleaved with device writes and with the record stream throttled: each becomes one
    IRQ_MSI record with its port, requester ID, address and first payload DW, in the order
    its port received them."""
    tb = await _start(dut)
    await _open_msi_window(tb, MSI_BASE_64, MSI_BASE_64 + 0xF_FFFF)
    tb.irq.random = random.Random(tb.seed + 5)
    tb.irq.ready_prob = 0.4
    records = InboundRecords()
    generator = random.Random(tb.seed)

    async def device(port):
        injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        link = tb.links[port]
        for index in range(48):
            await wait_for(tb, lambda: 3 * index - link.released[FC_POSTED][0] < 48, 20000,
                           "posted credits")
            function = generator.randrange(3)
            requester = _requester(tb, port) | function
            address = MSI_BASE_64 + 0x1000 * port + 0x10 * generator.randrange(256)
            data = generator.getrandbits(32)
            extra = b"\xEE" * 4 if index == 7 else b""
            _msi(injector, address, data, requester, extra)
            records.expect(port, IRQ_MSI, requester, address, data)
            target = 0x70000 + 0x4000 * port + 0x40 * index
            injector.memory_write(target, pattern(target ^ 0x11, 64), requester_id=requester)
            injector.memory_write(target + 0x2000, pattern(target ^ 0x22, 32),
                                  requester_id=requester)
            await ClockCycles(dut.clk, generator.randrange(1, 20))

    tasks = [cocotb.start_soon(device(port)) for port in range(tb.build.ports)]
    await wait_for(tb, lambda: all(task.done() for task in tasks), 100000, "MSI-X traffic")
    total = 48 * tb.build.ports
    await wait_for(tb, lambda: len(tb.irq.of_kind(IRQ_MSI)) >= total, 20000,
                   f"{total} IRQ_MSI records")
    tb.irq.ready_prob = 1.0
    dut.irq_ready.value = 1
    await ClockCycles(dut.clk, 200)
    for port in range(tb.build.ports):
        for index in range(48):
            target = 0x70000 + 0x4000 * port + 0x40 * index
            if tb.memory.read(target, 64) != pattern(target ^ 0x11, 64) or \
                    tb.memory.read(target + 0x2000, 32) != pattern(target ^ 0x22, 32):
                tb.model.error(f"port {port} device write {index} not in memory")
                break
    _check_inbound_records(tb, records, {IRQ_MSI})
    await _finish(tb)


@cocotb.test()
async def record_backpressure(dut):
    """The record stream held while port 0 sends 60 MSI writes and then 4 device writes, and
    port 1 sends device writes only: port 0's posted path stops short of its last requests,
    port 1 is not held, and after the stream frees every record leaves, none dropped, in
    order."""
    tb = await _start(dut)
    await _open_msi_window(tb, MSI_BASE_32, MSI_BASE_32 + 0xFFF)
    records = InboundRecords()
    dut.irq_ready.value = 0
    feeding = ErrorInjector(tb.links[0], tb.model.ports[0].requester_id)
    other = ErrorInjector(tb.links[1], tb.model.ports[1].requester_id)
    requester = _requester(tb, 0)
    for index in range(60):
        _msi(feeding, MSI_BASE_32 + 4 * (index % 64), 0xB000 + index, requester)
        records.expect(0, IRQ_MSI, requester, MSI_BASE_32 + 4 * (index % 64), 0xB000 + index)
    for index in range(4):
        address = 0x90000 + 0x40 * index
        feeding.memory_write(address, pattern(address ^ 0x66, 64), requester_id=requester)
    for index in range(16):
        address = 0x98000 + 0x40 * index
        other.memory_write(address, pattern(address ^ 0x99, 64),
                           requester_id=_requester(tb, 1))
    await ClockCycles(dut.clk, 3000)
    held_release = tb.links[0].released[FC_POSTED][0]
    if tb.irq.of_kind(IRQ_MSI):
        tb.model.error("IRQ_MSI record taken while irq_ready is low")
    if held_release >= 64:
        tb.model.error("port 0 released the credits of all 64 posted requests while its "
                       "records were held")
    for index in range(16):
        address = 0x98000 + 0x40 * index
        if tb.memory.read(address, 64) != pattern(address ^ 0x99, 64):
            tb.model.error(f"port 1 device write {index} held by port 0's records")
            break
    tb.log.info(f"port 0 posted credits released while held: {held_release} of 64")
    dut.irq_ready.value = 1
    await wait_for(tb, lambda: len(tb.irq.of_kind(IRQ_MSI)) >= 60, 5000, "60 IRQ_MSI records")
    await ClockCycles(dut.clk, 500)
    for index in range(4):
        address = 0x90000 + 0x40 * index
        if tb.memory.read(address, 64) != pattern(address ^ 0x66, 64):
            tb.model.error(f"port 0 device write {index} behind the records not in memory")
    _check_inbound_records(tb, records, {IRQ_MSI})
    await _finish(tb)


@cocotb.test()
async def device_read_after_own_write(dut):
    """A device read behind the same device's posted write, with B held: no AR and no
    completion for the read until the write's B, with or without RO, and with IDO from
    another function, because RO and IDO do not relax the inbound posted wait. The read then
    returns the new bytes. A read on another port meanwhile is served."""
    tb = await _start(dut)
    port = 2
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    other_catcher = CompletionCatcher(3)
    tb.links[3].listeners.append(other_catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    other = ErrorInjector(tb.links[3], tb.model.ports[3].requester_id)
    watch = PortBWatch(tb, port)
    b_channel = tb.memory.write_if.b_channel
    expected = bytearray(pattern(0, MEMORY_SIZE))
    cases = (("plain", 0, 0), ("RO", RO, 0), ("IDO from another function", IDO, 1),
             ("RO and IDO", RO | IDO, 1))
    for tag, (name, attr, function) in enumerate(cases, start=50):
        address = 0xA0000 + 0x400 * tag
        fresh = bytes((tag * 29 + index) & 0xFF for index in range(96))
        hold(b_channel)
        injector.memory_write(address, fresh, requester_id=_requester(tb, port))
        expected[address:address + 96] = fresh
        read = _read_template(address, 96, tag)
        read.requester_id = PcieId.from_int(_requester(tb, port) | function)
        read.attr = attr
        injector._send_tlp("dma", read, f"MRd {name}")
        other.memory_read(0xB0000 + 0x100 * tag, 64, requester_id=_requester(tb, 3), tag=tag)
        ar_before = len(watch.ar_cycles)
        await ClockCycles(dut.clk, 1200)
        if tag in catcher.by_tag or len(watch.ar_cycles) != ar_before:
            tb.model.error(f"{name}: the device read went to host memory while the B of the "
                           f"earlier write was held")
        if tag not in other_catcher.by_tag:
            tb.model.error(f"{name}: a read on port 3 waited for port {port}'s held B")
        b_count = len(watch.cycles)
        resume(b_channel)
        await wait_for(tb, lambda: tag in catcher.by_tag, 5000, f"completion of the {name} read")
        if watch.ar_cycles[ar_before:] and watch.cycles[b_count:] and \
                watch.ar_cycles[ar_before] <= watch.cycles[b_count]:
            tb.model.error(f"{name}: AR at {watch.ar_cycles[ar_before]}, before the B at "
                           f"{watch.cycles[b_count]}")
        for problem in split_problems(read, catcher.by_tag.get(tag, []), 64, 128,
                                      lambda byte: expected[byte]):
            tb.model.error(f"{name} read after write: {problem}")
        completions = catcher.by_tag.get(tag, [])
        if completions and any(cpl.attr != attr for cpl in completions):
            tb.model.error(f"{name}: completion attributes {[cpl.attr for cpl in completions]}, "
                           f"{attr} copied from the request expected")

    # A zero-length read flushes the device's writes, so it is answered only after their B
    tag = 60
    hold(b_channel)
    injector.memory_write(0xA8000, pattern(0x99, 64), requester_id=_requester(tb, port))
    flush = _read_template(0xA8004, 4, tag)
    flush.requester_id = PcieId.from_int(_requester(tb, port))
    flush.first_be = 0
    injector._send_tlp("dma", flush, "zero-length MRd")
    await ClockCycles(dut.clk, 1200)
    if tag in catcher.by_tag:
        tb.model.error("zero-length read answered while the B of the write before it was held")
    b_count = len(watch.cycles)
    resume(b_channel)
    await wait_for(tb, lambda: tag in catcher.by_tag, 5000, "completion of the zero-length read")
    got = catcher.by_tag.get(tag, [])
    shapes = [(len(cpl.data), cpl.byte_count, cpl.lower_address) for cpl in got]
    if shapes != [(4, 1, 0x04)]:
        tb.model.error(f"zero-length read answered with {shapes}, one CplD with 4 bytes, Byte "
                       f"Count 1 and Lower Address 0x04 expected")
    if got and watch.cycles[b_count:] and catcher.cycles[tag][0] <= watch.cycles[b_count]:
        tb.model.error("zero-length read answered before the B of the write before it")
    await _finish(tb)


@cocotb.test()
async def dma_poisoned_write(dut):
    """A device write with EP set is dropped and logged as POISONED_REQ with its header, so
    memory keeps its bytes and a read of them by the same device returns the old data. The
    next clean write lands."""
    tb = await _start(dut)
    port = 0
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    await enable_records(tb, port)
    address = 0xC0040
    injector.memory_write(address, bytes([0xEE]) * 64, poisoned=True,
                          requester_id=_requester(tb, port))
    request = injector.memory_read(address, 64, requester_id=_requester(tb, port), tag=3).tlp
    await wait_for(tb, lambda: 3 in catcher.by_tag, 5000, "read after the poisoned write")
    for problem in split_problems(request, catcher.by_tag.get(3, []), 64, 128, pattern_byte):
        tb.model.error(f"read after the poisoned write: {problem}")
    if tb.memory.read(address, 64) != pattern(address, 64):
        tb.model.error("the poisoned write changed memory")
    await ClockCycles(dut.clk, 64)
    await check_error_block(tb, [port])
    await clear_errors(tb, port)
    injector.memory_write(address, bytes([0x77]) * 64, requester_id=_requester(tb, port))
    await ClockCycles(dut.clk, 400)
    if tb.memory.read(address, 64) != bytes([0x77]) * 64:
        tb.model.error("the clean write after the poisoned one is not in memory")
    await _finish(tb)


@cocotb.test()
async def err_messages(dut):
    """ERR_COR, ERR_NONFATAL and ERR_FATAL from several functions below every port, with
    records enabled: one forwarded record each with its port and requester ID, in the order
    each port received them, the error log and counts, and containment on ERR_FATAL only
    where CONTAIN_CTRL.FATAL_MSG is set."""
    tb = await _start(dut)
    records = InboundRecords()
    for port in range(tb.build.ports):
        await enable_records(tb, port)
    ports = list(range(tb.build.ports))
    kinds = {MSG_ERR_COR: IRQ_ERR_COR, MSG_ERR_NONFATAL: IRQ_ERR_NONFATAL}
    generator = random.Random(tb.seed)

    # A message behind a device write is logged on arrival and recorded after the B
    b_channel = tb.memory.write_if.b_channel
    hold(b_channel)
    injector = ErrorInjector(tb.links[2], tb.model.ports[2].requester_id)
    injector.memory_write(0xE0000, pattern(0x44, 64), requester_id=_requester(tb, 2))
    injector.message(MSG_ERR_NONFATAL, requester_id=_requester(tb, 2))
    records.expect(2, IRQ_ERR_NONFATAL, _requester(tb, 2), 0, 0)
    await ClockCycles(dut.clk, 600)
    await check_error_block(tb, [2])
    if tb.irq.of_kind(IRQ_ERR_NONFATAL):
        tb.model.error("ERR_NONFATAL record left while the B of the write before it was held")
    resume(b_channel)
    await wait_for(tb, lambda: tb.irq.of_kind(IRQ_ERR_NONFATAL), 3000, "ERR_NONFATAL record")
    await clear_errors(tb, 2)

    # Non-fatal and correctable messages, several per port
    for round_index in range(6):
        for port in ports:
            injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
            code = generator.choice(list(kinds))
            requester = _requester(tb, port) | generator.randrange(8)
            injector.message(code, requester_id=requester)
            records.expect(port, kinds[code], requester, 0, 0)
        await ClockCycles(dut.clk, 40)
    await ClockCycles(dut.clk, 200)
    await check_error_block(tb)
    for port in ports:
        await clear_errors(tb, port)

    # ERR_FATAL with FATAL_MSG set on port 0 and cleared on port 1
    block = tb.model.containment.blocks[1]
    block_bits = message_bits(tb, 1) & ~CONTAIN_FATAL_MSG
    await tb.write_register(error_register(1, CONTAIN_CTRL), block_bits)
    for port in (0, 1):
        injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        requester = _requester(tb, port) | 5
        injector.message(MSG_ERR_FATAL, requester_id=requester)
        records.expect(port, IRQ_ERR_FATAL, requester, 0, 0)
    await wait_contained(tb, 0)
    await ClockCycles(dut.clk, 200)
    if tb.followers[1].rises:
        tb.model.error("port 1 took its link down for ERR_FATAL with FATAL_MSG clear")
    if not block.fatal_msg and tb.model.containment.current(1) is not None:
        tb.model.error("the model contained port 1 with FATAL_MSG clear")
    await check_error_block(tb)
    await request_release(tb, 0)
    await wait_released(tb, 0)
    _check_inbound_records(tb, records, {IRQ_ERR_COR, IRQ_ERR_NONFATAL, IRQ_ERR_FATAL})
    await _finish(tb)


@cocotb.test()
async def err_message_behind_held_writes(dut):
    """Error messages behind five device writes whose AW host memory holds: ERR_COR and
    ERR_NONFATAL are logged and counted at once and forwarded once the writes are taken, and
    ERR_FATAL with CONTAIN_CTRL.FATAL_MSG set starts containment at once, and its record still
    leaves."""
    tb = await _start(dut)
    records = InboundRecords()
    port = 0
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    requester = _requester(tb, port)
    aw_channel = tb.memory.write_if.aw_channel

    # Messages after the logging delay of other kinds, with their records held
    hold(aw_channel)
    for index in range(5):
        injector.memory_write(0xE0000 + 0x100 * index, pattern(0x44 + index, 64),
                              requester_id=requester)
    for code, kind in ((MSG_ERR_COR, IRQ_ERR_COR), (MSG_ERR_NONFATAL, IRQ_ERR_NONFATAL)):
        injector.message(code, requester_id=requester)
        records.expect(port, kind, requester, 0, 0)
    await ClockCycles(dut.clk, 60)
    await check_error_block(tb, [port])
    if tb.irq.of_kind(IRQ_ERR_COR) or tb.irq.of_kind(IRQ_ERR_NONFATAL):
        tb.model.error("error message record left before the writes ahead of it")
    resume(aw_channel)
    await wait_for(tb, lambda: tb.irq.of_kind(IRQ_ERR_NONFATAL), 3000, "ERR_NONFATAL record")
    await tb.wait_idle(limit=20000)
    await clear_errors(tb, port)

    # ERR_FATAL behind held writes starts containment, and its record survives it
    hold(aw_channel)
    for index in range(5):
        injector.memory_write(0xE1000 + 0x100 * index, pattern(0x55 + index, 64),
                              requester_id=requester)
    injector.message(MSG_ERR_FATAL, requester_id=requester)
    records.expect(port, IRQ_ERR_FATAL, requester, 0, 0)
    await ClockCycles(dut.clk, 60)
    if await read_state(tb, port) == STATE_RUNNING:
        tb.model.error("ERR_FATAL behind writes with AW held did not start containment")
    await check_error_block(tb, [port])
    resume(aw_channel)
    await wait_contained(tb, port)
    await wait_for(tb, lambda: tb.irq.of_kind(IRQ_ERR_FATAL), 3000, "ERR_FATAL record")
    await request_release(tb, port)
    await wait_released(tb, port)
    _check_inbound_records(tb, records, {IRQ_ERR_COR, IRQ_ERR_NONFATAL, IRQ_ERR_FATAL})
    await _finish(tb)


@cocotb.test()
async def intx_overlap(dut):
    """INTA to INTD asserted and deasserted by the devices of every port in random overlap,
    with the record stream free and then throttled: each pin's records alternate starting
    with assert, follow the OR of the port levels, and end at the final level."""
    tb = await _start(dut)
    generator = random.Random(tb.seed + 3)
    levels = [[False] * 4 for _ in range(tb.build.ports)]
    injectors = [ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
                 for port in range(tb.build.ports)]
    for step in range(120):
        if step == 60:
            tb.irq.random = random.Random(tb.seed + 4)
            tb.irq.ready_prob = 0.2
        port = generator.randrange(tb.build.ports)
        pin = generator.randrange(4)
        level = not levels[port][pin] if generator.random() < 0.8 else levels[port][pin]
        levels[port][pin] = level
        injectors[port].intx(pin, level, requester_id=_requester(tb, port))
        await ClockCycles(dut.clk, generator.choice((1, 2, 8, 30)))
        if step < 60:
            await ClockCycles(dut.clk, 40)
            for each in range(4):
                wanted = any(levels[source][each] for source in range(tb.build.ports))
                records = [record for record in tb.irq.of_kind(IRQ_INTX)
                           if record[5] & 3 == each]
                now = bool(records[-1][5] >> 8 & 1) if records else False
                if now != wanted:
                    tb.model.error(f"step {step}: pin {each} last record level {int(now)}, "
                                   f"OR of the port levels {int(wanted)}")
    tb.irq.ready_prob = 1.0
    dut.irq_ready.value = 1
    await ClockCycles(dut.clk, 200)
    for pin in range(4):
        records = [record for record in tb.irq.of_kind(IRQ_INTX) if record[5] & 3 == pin]
        values = [record[5] >> 8 & 1 for record in records]
        if any(values[index] == values[index - 1] for index in range(1, len(values))) or \
                (values and values[0] != 1):
            tb.model.error(f"pin {pin} records {values} do not alternate from 1")
        wanted = any(levels[source][pin] for source in range(tb.build.ports))
        if bool(values and values[-1]) != wanted:
            tb.model.error(f"pin {pin} ends at {values[-1] if values else 0}, OR of the port "
                           f"levels {int(wanted)}")
        for record in records:
            if record[2] or record[3] or record[4] or record[5] & ~0x103:
                tb.model.error(f"INTx record {record} carries fields other than pin and level")
    for port in range(tb.build.ports):
        for pin in range(4):
            if levels[port][pin]:
                injectors[port].intx(pin, False, requester_id=_requester(tb, port))
    await ClockCycles(dut.clk, 200)
    for pin in range(4):
        records = [record for record in tb.irq.of_kind(IRQ_INTX) if record[5] & 3 == pin]
        if records and records[-1][5] >> 8 & 1:
            tb.model.error(f"pin {pin} still asserted after every port deasserted it")
    await _finish(tb)


@cocotb.test()
async def dma_completion_order(dut):
    """Device reads of several sizes, zero-length reads and I/O reads on one port, with R
    throttled: every request is answered, and the completions of each one leave in address
    order. Completions of different requests may pass one another."""
    tb = await _start(dut)
    port = 1
    requester = _requester(tb, port)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    tb.memory.read_if.r_channel.set_pause_generator(pause_pattern(tb.seed + 9, 0.6))
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    order = catcher.order
    generator = random.Random(tb.seed + 2)
    requests = []
    for tag in range(40):
        choice = generator.random()
        if choice < 0.2:
            request = _unsupported_request(TlpType.IO_READ, requester, tag)
            injector._send_tlp("request", request, "IO read")
        elif choice < 0.35:
            request = _read_template(0xD0000 + 0x40 * tag, 4, tag)
            request.requester_id = PcieId.from_int(requester)
            request.first_be = 0
            injector._send_tlp("dma", request, "zero-length MRd")
        else:
            length = generator.choice((4, 64, 200, 512, 1024))
            request = injector.memory_read(0xD0000 + 0x400 * tag, length,
                                           requester_id=requester, tag=tag).tlp
        requests.append(request)
        await wait_for(tb, lambda: tag + 1 - tb.links[port].released[FC_NONPOSTED][0] < 32,
                       20000, "non-posted credits")
    await wait_for(tb, lambda: set(order) >= set(range(40)), 40000, "every completion")
    resume(tb.memory.read_if.r_channel)
    reads = [request for request in requests
             if request.fmt_type == TlpType.MEM_READ and request.first_be]
    await _drain(tb, catcher, reads)
    if sorted(set(order)) != list(range(40)):
        tb.model.error(f"completions for tags {sorted(set(order))}, 0 to 39 expected")
    for request in requests:
        if request.fmt_type != TlpType.MEM_READ:
            continue
        for problem in split_problems(request, catcher.by_tag.get(request.tag, []), 64, 128,
                                      pattern_byte):
            tb.model.error(f"device read {request.tag}: {problem}")
    await _finish(tb)


def _request(fmt_type, address, length_dw, first_be, last_be, requester, tag=0, data=None):
    tlp = Tlp()
    tlp.fmt_type = fmt_type
    tlp.requester_id = PcieId.from_int(requester)
    tlp.tag = tag
    tlp.address = address & ~3
    if data is not None:
        tlp.data = bytearray(data)
    tlp.length = length_dw
    tlp.first_be = first_be
    tlp.last_be = last_be
    return tlp


def _send_beats(injector, kind, tlp, dw_counts, detail):
    """Queue a TLP whose payload beats carry the given DW counts, whatever its Length says."""
    beats = []
    for index, count in enumerate(dw_counts):
        data = int.from_bytes(bytes((index * 16 + lane) & 0xFF for lane in range(4 * count)),
                              "little")
        beats.append(Beat(header_int(tlp.pack_header()) if index == 0 else 0, data,
                          index == 0, index == len(dw_counts) - 1, count))
    injected = InjectedTlp(kind, beats[0].hdr, tlp, detail)
    beats[-1].tlp = injected
    injector.link.rx_beats.extend(beats)
    return injected


@cocotb.test()
async def dma_malformed_requests(dut):
    """Each request rule of the parser broken once: a read across 4 KB, Length 1 with a Last
    BE, a longer read with a First BE of 0000, non-contiguous byte enables, an I/O read of two
    DWs, and writes whose later beats break their Length. Each is dropped and counted as
    malformed, reaches neither AXI nor a completion, and releases its credits. The allowed
    sparse enables (Length 1, and Length 2 on a QW-aligned address) are served."""
    tb = await _start(dut)
    tb.model.containment.accept_completions = False
    port = 3
    requester = _requester(tb, port)
    await _set_mps(tb, port, 256)
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    link = tb.links[port]
    issued = tb.dma.issued[port]
    write = TlpType.MEM_WRITE
    read = TlpType.MEM_READ
    cases = [
        ("MRd across 4 KB", _request(read, 0x31FF0, 8, 0xF, 0xF, requester, tag=1), None),
        ("MRd Length 1 with Last BE", _request(read, 0x32000, 1, 0xF, 0x1, requester, tag=2),
         None),
        ("MRd Length 3 with First BE 0000",
         _request(read, 0x32100, 3, 0x0, 0xF, requester, tag=3), None),
        ("MWr First BE 1010", _request(write, 0x32200, 3, 0xA, 0xF, requester,
                                       data=bytes([0xAB]) * 12), None),
        ("MWr Last BE 0101", _request(write, 0x32300, 3, 0xF, 0x5, requester,
                                      data=bytes([0xAB]) * 12), None),
        ("MWr Length 2 off a QW with sparse enables",
         _request(write, 0x32404, 2, 0x3, 0xC, requester, data=bytes([0xAB]) * 8), None),
        ("IORd of two DWs", _request(TlpType.IO_READ, 0x100, 2, 0xF, 0xF, requester, tag=4),
         None),
        ("MWr with a short middle beat", _request(write, 0x32500, 40, 0xF, 0xF, requester),
         (16, 8, 16)),
        ("MWr with more DWs than its Length", _request(write, 0x32600, 40, 0xF, 0xF,
                                                       requester), (16, 16, 16)),
    ]
    for detail, tlp, beats in cases:
        released = list(link.released[FC_POSTED]), list(link.released[FC_NONPOSTED])
        if beats is None:
            injector._send_tlp("malformed", tlp, detail)
        else:
            _send_beats(injector, "malformed", tlp, beats, detail)
        await ClockCycles(dut.clk, 64)
        await check_error_block(tb, [port])
        await clear_errors(tb, port)
        if link.released[FC_POSTED] == released[0] and \
                link.released[FC_NONPOSTED] == released[1]:
            tb.model.error(f"{detail}: no credit released for the dropped request")
    if tb.dma.issued[port] != issued:
        tb.model.error(f"{tb.dma.issued[port] - issued} AXI transactions for malformed "
                       f"requests")
    if tb.memory.read(0x32000, 0x800) != pattern(0x32000, 0x800):
        tb.model.error("a malformed write changed memory")
    if catcher.by_tag:
        tb.model.error(f"completions for malformed requests, tags {sorted(catcher.by_tag)}")

    # Sparse enables that the rules allow
    tb.model.containment.accept_completions = True
    injector._send_tlp("dma", _request(write, 0x33000, 1, 0x5, 0x0, requester,
                                       data=b"\x11\x22\x33\x44"), "MWr First BE 0101")
    injector._send_tlp("dma", _request(write, 0x33008, 2, 0x3, 0xC, requester,
                                       data=bytes(range(0x50, 0x58))), "MWr QW sparse")
    injector._send_tlp("dma", _request(read, 0x33040, 2, 0x1, 0x8, requester, tag=9),
                       "MRd QW sparse")
    await wait_for(tb, lambda: 9 in catcher.by_tag, 3000, "completion of the sparse read")
    await ClockCycles(dut.clk, 200)
    expected = bytearray(pattern(0x33000, 16))
    expected[0] = 0x11
    expected[2] = 0x33
    expected[8:10] = bytes([0x50, 0x51])
    expected[14:16] = bytes([0x56, 0x57])
    if tb.memory.read(0x33000, 16) != bytes(expected):
        tb.model.error(f"sparse writes left {tb.memory.read(0x33000, 16).hex()}, expected "
                       f"{bytes(expected).hex()}")
    shapes = [(int(cpl.status), len(cpl.data), cpl.byte_count, cpl.lower_address)
              for cpl in catcher.by_tag.get(9, [])]
    if shapes != [(0, 8, 8, 0x40)]:
        tb.model.error(f"sparse read answered with {shapes}, one CplD of two DWs with Byte "
                       f"Count 8 and Lower Address 0x40 expected")
    await _finish(tb)


# Host memory of two slaves interleaved at 4 KB: even pages on slave 0, odd pages on slave 1
PAGE_BYTES = 4096
DMA_CTRL_ENABLE = 1 << 0
B_ROUND_TRIP = 533


def _page(slave, index):
    return 0x10000 + PAGE_BYTES * (2 * index + slave)


async def _start_two_slaves(dut, **memory):
    tb = Testbench(dut, host_memory=lambda bench: TwoSlaveMemory(
        dut, MEMORY_SIZE, dut.clk, dut.rst_n, error=bench.model.error, **memory))
    tb.model.containment.built = True
    await tb.start(timeout_ticks=40, tick_prescaler=0)
    tb.model.containment.accept_completions = True
    tb.memory.write(0, pattern(0, MEMORY_SIZE))
    rules = tb.dma_rules
    for port in range(tb.build.ports):
        await _set_mps(tb, port, 512)
    return tb, rules


async def _reads_to(tb, port, addresses, length, first_tag=0):
    """Device reads at the given addresses, inside the port's non-posted credits. The count of
    reads sent is kept on the link, so streams one after another share the credits."""
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    link = tb.links[port]
    if not hasattr(link, "reads_sent"):
        link.reads_sent = link.released[FC_NONPOSTED][0]
    requests = []
    for index, address in enumerate(addresses):
        await wait_for(tb, lambda: link.reads_sent - link.released[FC_NONPOSTED][0]
                       < NONPOSTED_HEADERS, 20000, "non-posted credits")
        requests.append(injector.memory_read(address, length, requester_id=_requester(tb, port),
                                             tag=(first_tag + index) % 256).tlp)
        link.reads_sent += 1
        await ClockCycles(tb.dut.clk, 1)
    return requests


def _rate_of(cycles, start, beats):
    """Beats per cycle over the middle half of `beats` beats from index start."""
    window = cycles[start:start + beats]
    if len(window) < beats or beats < 8:
        return 0.0
    first, last = window[beats // 4], window[3 * beats // 4]
    return (3 * beats // 4 - beats // 4) / max(1, last - first)


async def _fast_reads(tb, streams, ports, slow_ports, count):
    """Each port in ports streams 512-byte reads to slave 0, while each port in slow_ports
    first sends 4 KB reads to slave 1. Returns each fast port's completion rate."""
    catchers = {}
    for port in set(ports) | set(slow_ports):
        catchers[port] = CompletionCatcher(port)
        tb.links[port].listeners.append(catchers[port])
    start = {port: len(streams[port].cycles) for port in ports}
    tasks = []
    slow_reads = {port: 1 if port in ports else 3 for port in slow_ports}
    # The slow reads go first, because two streams of one port would share its credits
    for port, reads in slow_reads.items():
        tasks.append(cocotb.start_soon(_reads_to(
            tb, port, [_page(1, 40 + 4 * port + index) for index in range(reads)], 4096, 200)))
    for task in tasks:
        await task
    sent = tb.cycle
    for port in ports:
        tasks.append(cocotb.start_soon(_reads_to(
            tb, port, [_page(0, index // 8) + 512 * (index % 8) for index in range(count)], 512)))
    await wait_for(tb, lambda: all(task.done() for task in tasks), 40000, "device reads sent")
    requests = {}
    for task in tasks:
        for request in task.result():
            port = next(port for port in catchers if int(request.requester_id) ==
                        _requester(tb, port))
            requests.setdefault(port, []).append(request)
    for port, catcher in catchers.items():
        await _drain(tb, catcher, requests[port])
        _check_reads(tb, catcher, requests[port])
        tb.links[port].listeners.remove(catcher)
    # From the first fast read sent to the last beat of its stream, so a stall before the
    # first completion counts
    beats = count * 512 // tb.build.beat_bytes
    return {port: beats / max(1, streams[port].cycles[start[port] + beats - 1] - sent)
            for port in ports}


@cocotb.test()
async def dma_slow_slave(dut):
    """DR-22 and DR-23: one slave answers reads after 2,000 cycles and the other after 100.
    Ports 0 and 1 stream 512-byte reads to the fast slave, alone and then while port 0 has a
    4 KB read and port 2 has three waiting at the slow slave. The reads to the fast slave keep
    their rate on both ports."""
    tb, rules = await _start_two_slaves(dut, read_latency=(100, 2000))
    ports = (0, 1)
    streams = {port: BeatCycles(tb, getattr(dut, f"p{port}_tx_valid"),
                                getattr(dut, f"p{port}_tx_ready")) for port in ports}
    alone = await _fast_reads(tb, streams, ports, (), 80)
    await tb.wait_idle(limit=20000)
    slowed = await _fast_reads(tb, streams, ports, (0, 2), 80)
    for port in ports:
        tb.log.info(f"port {port}: {100 * alone[port]:.1f}% of the cycles carry a completion "
                    f"beat alone, {100 * slowed[port]:.1f}% with reads waiting at the slow slave")
        if slowed[port] < 0.95 * alone[port]:
            tb.model.error(f"port {port}: reads to the fast slave fell from "
                           f"{100 * alone[port]:.1f}% to {100 * slowed[port]:.1f}% while "
                           f"reads waited at the slow slave")
    await _finish(tb)


@cocotb.test()
async def dma_throughput_two_slaves(dut):
    """DR-22: 4 KB device reads that alternate between two slaves with 100 cycles of latency
    fill the link with completions."""
    tb, rules = await _start_two_slaves(dut, read_latency=(100, 100))
    port = 0
    tx = BeatCycles(tb, getattr(dut, f"p{port}_tx_valid"), getattr(dut, f"p{port}_tx_ready"))
    catcher = CompletionCatcher(port)
    tb.links[port].listeners.append(catcher)
    count = 48
    requests = await _reads_to(tb, port, [_page(index % 2, index // 2) for index in range(count)],
                               4096)
    await _drain(tb, catcher, requests)
    _check_reads(tb, catcher, requests)
    rate = _rate_of(tx.cycles, 0, count * 4096 // tb.build.beat_bytes)
    target_line(tb, "dma_read_two_slaves", f"{100 * rate:.1f}% of the cycles carry a "
                f"completion beat ({count} reads of 4 KB alternating between two slaves at 100 "
                f"cycles, peak {rules.peak_reads[port]} reads on AXI)",
                f">= {100 * LINK_SHARE:.1f}%")
    if rate < LINK_SHARE:
        tb.model.error(f"4 KB reads over two slaves: {100 * rate:.1f}% of the link")
    await _finish(tb)


@cocotb.test()
async def dma_throughput_write_round_trip(dut):
    """DR-26: device writes of MPS bytes at MPS 128, 256 and 512 fill the link when every B
    comes back 533 cycles (1 us) after the last W beat of its write."""
    tb, rules = await _start_two_slaves(dut, granule=MEMORY_SIZE,
                                        write_latency=(B_ROUND_TRIP, B_ROUND_TRIP))
    port = 0
    w = BeatCycles(tb, dut.m_axi_wvalid, dut.m_axi_wready)
    count = 384
    for mps in (128, 256, 512):
        await _set_mps(tb, port, mps)
        start = len(w.cycles)
        await _write_stream(tb, port, mps, count)
        await wait_for(tb, lambda: len(w.cycles) - start >= count * mps // tb.build.beat_bytes,
                       40000, "W beats of the device writes")
        rate = _rate_of(w.cycles, start, count * mps // tb.build.beat_bytes)
        target_line(tb, f"dma_write_{mps}_round_trip_{B_ROUND_TRIP}", f"{100 * rate:.1f}% of "
                    f"the cycles carry a W beat ({count} writes of {mps} bytes, peak "
                    f"{rules.peak_writes[port]} waiting for B)", f">= {100 * LINK_SHARE:.1f}%")
        if rate < LINK_SHARE:
            tb.model.error(f"writes of {mps} bytes with a B round trip of {B_ROUND_TRIP} cycles: "
                           f"{100 * rate:.1f}% of the link")
        await tb.wait_idle(limit=100000)
        await ClockCycles(dut.clk, 2 * B_ROUND_TRIP)
        for address in (0x80000, 0x80000 + mps * (count - 1)):
            if tb.memory.read(address, mps) != pattern(address ^ 0x33, mps):
                tb.model.error(f"device write at {address:#x} not in memory")
    await _finish(tb)


class FlagPoller:
    """A reader of host memory that polls a flag every cycle and reads the data once the flag
    shows, as a CPU waiting for a device would."""

    def __init__(self, tb, data_address, data, flag_address, flag):
        self.memory = tb.memory
        self.data_address = data_address
        self.data = data
        self.flag_address = flag_address
        self.flag = flag
        self.seen = None
        self.stale = None
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        if self.seen is not None:
            return
        if self.memory.read(self.flag_address, len(self.flag)) == self.flag:
            self.seen = cycle
            if self.memory.read(self.data_address, len(self.data)) != self.data:
                self.stale = cycle


async def _data_then_flag(tb, port, data_address, flag_address, salt):
    data = pattern(data_address ^ salt, 512)
    flag = bytes([salt & 0xFF] * 16)
    poller = FlagPoller(tb, data_address, data, flag_address, flag)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    injector.memory_write(data_address, data, requester_id=_requester(tb, port))
    injector.memory_write(flag_address, flag, requester_id=_requester(tb, port))
    await wait_for(tb, lambda: poller.seen is not None, 20000, "the flag in host memory")
    return poller


@cocotb.test()
async def dma_ordered_write_poll(dut):
    """DR-21: host memory sends one ID's writes to two slaves at once, the data slave makes a
    write visible after 2,000 cycles and the flag slave after 20. A device writes 512 bytes of
    data and then a 16-byte flag in the next 4 KiB granule. With WRITE_ORDER clear this memory
    shows the flag first; with it set a reader that sees the flag must see the data."""
    tb, rules = await _start_two_slaves(dut, write_latency=(2000, 20), serialize_writes=False)
    port = 0
    poller = await _data_then_flag(tb, port, _page(0, 4), _page(1, 4), 0x5A)
    if poller.stale is None:
        tb.model.error("with WRITE_ORDER clear the flag never showed before its data, so this "
                       "host memory does not reproduce the reordering")
    await tb.wait_idle(limit=20000)
    await tb.write_register(GLOBAL_DMA_CTRL, DMA_CTRL_ENABLE | WRITE_ORDER
                            | (GRANULE_RESET << GRANULE_SHIFT))
    for index in range(4):
        poller = await _data_then_flag(tb, port, _page(0, 8 + index), _page(1, 8 + index),
                                       0x30 + index)
        if poller.stale is not None:
            tb.model.error(f"WRITE_ORDER set: the flag at {poller.flag_address:#x} showed at "
                           f"cycle {poller.seen} before its data at {poller.data_address:#x}")
    tb.log.info(f"{rules.ordered_checked} AWs checked against the ordered-write rule")
    await tb.write_register(GLOBAL_DMA_CTRL, DMA_CTRL_ENABLE | (GRANULE_RESET << GRANULE_SHIFT))
    await _finish(tb)


@cocotb.test()
async def dma_throughput_write_order(dut):
    """Device writes of 512 bytes to consecutive addresses over two slaves interleaved at
    4 KB, with a B round trip of 533 cycles, with WRITE_ORDER clear and set. The mode costs a
    round trip at every granule; no figure is stated, so both are printed."""
    tb, rules = await _start_two_slaves(dut, write_latency=(B_ROUND_TRIP, B_ROUND_TRIP),
                                        serialize_writes=False)
    port = 0
    w = BeatCycles(tb, dut.m_axi_wvalid, dut.m_axi_wready)
    count = 192
    for mode in (0, WRITE_ORDER):
        await tb.write_register(GLOBAL_DMA_CTRL, DMA_CTRL_ENABLE | mode
                                | (GRANULE_RESET << GRANULE_SHIFT))
        start = len(w.cycles)
        await _write_stream(tb, port, 512, count)
        await wait_for(tb, lambda: len(w.cycles) - start >= count * 512 // tb.build.beat_bytes,
                       200000, "W beats of the device writes")
        rate = _rate_of(w.cycles, start, count * 512 // tb.build.beat_bytes)
        name = "on" if mode else "off"
        cost = 4096 / (4096 / (LINK_SHARE * tb.build.beat_bytes) + B_ROUND_TRIP)
        target_line(tb, f"dma_write_order_{name}", f"{100 * rate:.1f}% of the cycles carry a "
                    f"W beat ({count} writes of 512 bytes over two slaves, B round trip "
                    f"{B_ROUND_TRIP} cycles)", "no stated target, the link needs "
                    f"{100 * LINK_SHARE:.1f}%" + (f", one round trip per 4 KiB gives about "
                                                   f"{100 * cost / tb.build.beat_bytes:.1f}%"
                                                   if mode else ""))
        await tb.wait_idle(limit=100000)
        await ClockCycles(dut.clk, 2 * B_ROUND_TRIP)
    tb.log.info(f"{rules.ordered_checked} AWs checked against the ordered-write rule")
    await tb.write_register(GLOBAL_DMA_CTRL, DMA_CTRL_ENABLE | (GRANULE_RESET << GRANULE_SHIFT))
    await _finish(tb)


@cocotb.test()
async def intx_held_stream(dut):
    """INTx changes while the record stream is held. A record takes its pin's level when it is
    offered, changes behind a held record merge, and a pin back at the level it sent last sends
    nothing. The model decides the records of every pin."""
    tb = await _start(dut)
    ports = tb.build.ports
    model = IntxRecords(ports)
    injectors = [ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
                 for port in range(ports)]

    async def send(port, pin, level):
        port %= ports
        injectors[port].intx(pin, level, requester_id=_requester(tb, port))
        await ClockCycles(dut.clk, 200)
        model.message(port, pin, level)

    async def set_ready(ready):
        dut.irq_ready.value = int(ready)
        model.set_ready(ready)
        await ClockCycles(dut.clk, 50)

    # INTB on offer while INTA of another port rises and falls behind it
    await set_ready(False)
    await send(0, 1, True)
    await send(1, 0, True)
    await send(1, 0, False)
    await set_ready(True)

    # INTB falls and is offered, then rises and falls on another port behind its own record
    await set_ready(False)
    await send(0, 1, False)
    await send(2, 1, True)
    await send(2, 1, False)
    await set_ready(True)

    # The stream is empty when INTC rises, so its record is offered at once and the fall follows
    await set_ready(False)
    await send(3, 2, True)
    await send(3, 2, False)
    await set_ready(True)

    for pin in range(4):
        seen = [record[5] >> 8 & 1 for record in tb.irq.of_kind(IRQ_INTX)
                if record[5] & 3 == pin]
        if seen != model.of_pin(pin):
            tb.model.error(f"pin {pin} records {seen}, the model expects {model.of_pin(pin)}")
    await _finish(tb)


@cocotb.test()
async def event_records_held_stream(dut):
    """IRQ_EVENT records take STATE and the severity bits when they are offered. With an INTx
    record held on the stream, port 1 goes through flushing to contained and sends one
    containment record, and an ERR_COR record of port 2 whose severity is rewritten while it
    waits carries the new severity."""
    tb = await _start(dut)
    containment = tb.model.containment
    port = 1
    other = 2 % tb.build.ports
    cor = KIND["MSG_ERR_COR"]
    intx = ErrorInjector(tb.links[0], tb.model.ports[0].requester_id)
    await tb.write_register(error_register(port, CONTAIN_CTRL),
                            message_bits(tb, port) | CONTAIN_STATE_IRQ)

    async def settled_state():
        await wait_for(tb, lambda: len(containment.state(port, tb.cycle)) == 1, 5000,
                       f"the model's state of port {port}")
        return min(containment.state(port, tb.cycle))

    # Containment behind a held INTA record, then release with the stream free
    dut.irq_ready.value = 0
    intx.intx(0, True, requester_id=_requester(tb, 0))
    await ClockCycles(dut.clk, 200)
    await trigger(tb, port)
    await wait_contained(tb, port)
    await ClockCycles(dut.clk, 100)
    expected = [await settled_state()]
    dut.irq_ready.value = 1
    await ClockCycles(dut.clk, 50)
    await request_release(tb, port)
    await wait_released(tb, port)
    await ClockCycles(dut.clk, 50)
    expected.append(await settled_state())
    states = [record[5] & 3 for record in tb.irq.of_kind(IRQ_EVENT)
              if record[2] == port and record[5] >> 16 & 1]
    if states != expected:
        tb.model.error(f"containment records of port {port} show states {states}, the model "
                       f"expects {expected}")

    # ERR_COR behind a held INTA record while its kind is made non-fatal
    await enable_records(tb, other, 1 << cor.code)
    dut.irq_ready.value = 0
    intx.intx(0, False, requester_id=_requester(tb, 0))
    await ClockCycles(dut.clk, 200)
    ErrorInjector(tb.links[other], tb.model.ports[other].requester_id).message(
        MSG_ERR_COR, requester_id=_requester(tb, other))
    await ClockCycles(dut.clk, 200)
    block = containment.blocks[other]
    word = block.severity[0] & ~(3 << 2 * cor.code) | 1 << 2 * cor.code
    await tb.write_register(error_register(other, ERR_SEVERITY0), word)
    severity = block.severity_code(cor)
    await ClockCycles(dut.clk, 50)
    dut.irq_ready.value = 1
    await ClockCycles(dut.clk, 100)
    records = [record for record in tb.irq.of_kind(IRQ_EVENT)
               if record[2] == other and not record[5] >> 16 & 1]
    if [record[5] >> 8 & 3 for record in records] != [severity]:
        tb.model.error(f"ERR_COR event records of port {other} {records}, one with severity "
                       f"{severity} expected")
    await clear_errors(tb, other)
    await _finish(tb)


# Device writes queued ahead of the message while host memory holds AWREADY low
HELD_WRITES = 5

# Cycles from the message's last beat to the APB read that must see it logged. Any kind
# reaches the status bit within a few cycles of its report, so this leaves the APB access and
# the pipelines of every reporting unit room.
LOG_DELAY = 24


@cocotb.test()
async def err_message_logged_behind_held_aw(dut):
    """ERR_COR, ERR_NONFATAL and then ERR_FATAL, each behind five device writes that host
    memory holds at AW. Each message must be counted, set its status bit and be logged on
    arrival, and ERR_FATAL must start containment then, while its record still waits for the
    writes."""
    tb = await _start(dut)
    port = 0
    block = tb.model.containment.blocks[port]
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    requester = _requester(tb, port)
    aw = tb.memory.write_if.aw_channel
    records = {MSG_ERR_COR: IRQ_ERR_COR, MSG_ERR_NONFATAL: IRQ_ERR_NONFATAL,
               MSG_ERR_FATAL: IRQ_ERR_FATAL}
    names = {MSG_ERR_COR: "MSG_ERR_COR", MSG_ERR_NONFATAL: "MSG_ERR_NONFATAL",
             MSG_ERR_FATAL: "MSG_ERR_FATAL"}

    for round_index, code in enumerate((MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL)):
        kind = KIND[names[code]]
        hold(aw)
        for index in range(HELD_WRITES):
            address = 0x40000 + 0x1000 * round_index + 0x40 * index
            injector.memory_write(address, pattern(address ^ 0x3C, 64), requester_id=requester)
        before = block.counts[kind.code]
        rises = len(tb.followers[port].rises)
        taken = len(tb.irq.of_kind(records[code]))
        injector.message(code, requester_id=requester)
        await wait_for(tb, lambda: block.counts[kind.code] > before, 2000,
                       f"the {kind.name} message on the receive stream")
        arrival = tb.cycle
        await ClockCycles(dut.clk, LOG_DELAY)

        # Logged on arrival, with the writes ahead of it still queued
        count = await tb.read_register(error_count_register(port, kind.name))
        status = await tb.read_register(error_register(port, ERR_STATUS))
        first = await tb.read_register(error_register(port, ERR_FIRST))
        if count != before + 1 or not status >> kind.code & 1 or not first & ERR_FIRST_VALID:
            tb.model.error(f"{kind.name} {tb.cycle - arrival} cycles after its last beat: "
                           f"ERR_COUNT {count} ({before + 1} expected), ERR_STATUS "
                           f"{status:#x}, ERR_FIRST {first:#x}")
        if code == MSG_ERR_FATAL and len(tb.followers[port].rises) == rises:
            tb.model.error(f"ERR_FATAL {tb.cycle - arrival} cycles after its last beat: "
                           f"link_disable_o still low")
        if len(tb.irq.of_kind(records[code])) > taken:
            tb.model.error(f"{kind.name} record left while the writes ahead of it were held")

        resume(aw)
        if code == MSG_ERR_FATAL:
            await wait_contained(tb, port)
            await request_release(tb, port)
            await wait_released(tb, port)
        else:
            await wait_for(tb, lambda: len(tb.irq.of_kind(records[code])) > taken, 4000,
                           f"the {kind.name} record after the writes")
        await check_error_block(tb, [port])
        await clear_errors(tb, port)
    await _finish(tb)


def _on_offer(dut):
    """The record on the stream now, in the form the record monitor keeps, or None."""
    if not int(dut.irq_valid.value):
        return None
    return (int(dut.irq_kind.value), int(dut.irq_port.value), int(dut.irq_requester_id.value),
            int(dut.irq_address.value), int(dut.irq_data.value))


async def _contained_behind_held_stream(tb, port, send):
    """Hold the record stream, let send() queue three records of the port, contain the port
    and free the stream. The record on offer at the trigger must leave first and unchanged,
    and the port's MSI and error records that leave must be the ones sent, in order. MSI
    records may be withdrawn, and the model checks that every error record leaves."""
    dut = tb.dut
    dut.irq_ready.value = 0
    sent = send()
    await ClockCycles(dut.clk, 200)
    offered = _on_offer(dut)
    if offered is None:
        tb.model.error("no record on offer with irq_ready low and three records queued")
    taken = len(tb.irq.records)
    await trigger(tb, port)
    await wait_contained(tb, port)
    await ClockCycles(dut.clk, 100)
    if len(tb.irq.records) != taken:
        tb.model.error("a record was taken while irq_ready was low")
    dut.irq_ready.value = 1
    await ClockCycles(dut.clk, 100)

    after = tb.irq.records[taken:]
    if offered is not None and (not after or tuple(after[0][1:]) != offered):
        tb.model.error(f"record on offer at the trigger {offered} did not leave first "
                       f"unchanged: {after[:1]}")
    kinds = {IRQ_MSI, IRQ_ERR_COR}
    left = [tuple(record[1:]) for record in after
            if record[2] == port and record[1] in kinds]
    queue = [record for record in sent if record[0] in kinds]
    position = 0
    for record in left:
        while position < len(queue) and queue[position] != record:
            position += 1
        if position == len(queue):
            tb.model.error(f"record {record} of contained port {port} was not sent, or left "
                           f"out of order, sent: {queue}")
            break
        position += 1
    tb.log.info(f"{len(left)} of {len(queue)} MSI and error records of port {port} left "
                f"after the trigger")
    await request_release(tb, port)
    await wait_released(tb, port)


async def _records_flow(tb, port, injector, requester, salt):
    """A device write and an MSI after the release: the port's posted numbering goes on."""
    address = 0x70000 + 0x100 * salt
    injector.memory_write(address, pattern(address, 64), requester_id=requester)
    data = 0xD000 + salt
    taken = len(tb.irq.of_kind(IRQ_MSI))
    _msi(injector, MSI_BASE_32 + 0x80, data, requester)
    await wait_for(tb, lambda: any(record[5] == data for record in
                                   tb.irq.of_kind(IRQ_MSI)[taken:]), 3000,
                   f"the MSI record of port {port} after the release")
    await wait_for(tb, lambda: tb.memory.read(address, 64) == pattern(address, 64), 3000,
                   f"the device write of port {port} after the release")


@cocotb.test()
async def msg_withdraw_on_contain(dut):
    """Three MSI writes, and then Assert_INTA, an MSI write and ERR_COR, each wait behind a
    held record stream when their port is contained. The inbound engine may withdraw the MSI
    records still waiting, and its assertions must allow that. At the ports the record on
    offer leaves unchanged, the others leave in order, the ERR_COR record among them, and
    after the release the port's device writes and MSI writes go on."""
    tb = await _start(dut)
    await _open_msi_window(tb, MSI_BASE_32, MSI_BASE_32 + 0xFFF)
    port = 0
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    requester = _requester(tb, port)

    def three_msi():
        sent = []
        for index in range(3):
            address = MSI_BASE_32 + 4 * index
            _msi(injector, address, 0xA000 + index, requester)
            sent.append((IRQ_MSI, port, requester, address, 0xA000 + index))
        return sent

    def intx_msi_cor():
        injector.intx(0, True, requester_id=requester)
        _msi(injector, MSI_BASE_32 + 0x40, 0xA100, requester)
        injector.message(MSG_ERR_COR, requester_id=requester)
        return [(IRQ_MSI, port, requester, MSI_BASE_32 + 0x40, 0xA100),
                (IRQ_ERR_COR, port, requester, 0, 0)]

    await _contained_behind_held_stream(tb, port, three_msi)
    await _records_flow(tb, port, injector, requester, 1)
    await _contained_behind_held_stream(tb, port, intx_msi_cor)
    await _records_flow(tb, port, injector, requester, 2)
    await _finish(tb)


class OfferWatch:
    """A record on offer must stay on irq_record_o, with irq_valid_o high, until it is taken
    (Interface, Signal conventions and Messages and interrupts)."""

    def __init__(self, tb):
        self.dut = tb.dut
        self.irq = tb.irq
        self.offered = None
        self.changed = []
        self.dropped = []
        self.offers = 0
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        record = _on_offer(self.dut)
        if self.offered is not None:
            if record is None:
                self.dropped.append((cycle, self.offered))
            elif record != self.offered:
                self.changed.append((cycle, self.offered, record))
        if record is not None and not self.offered:
            self.offers += 1
        # The record monitor samples first and logs the handshake of this cycle
        records = self.irq.records
        taken = record is not None and records and records[-1][0] == cycle
        self.offered = None if taken else record


# Trigger delays of the sweep, in cycles after the records are queued
OFFER_DELAYS = range(0, 40, 2)


@cocotb.test()
async def msg_offer_stable_on_contain(dut):
    """The record stream is taken a quarter of the cycles while the devices below ports 0 and
    1 send MSI writes, INTx messages and ERR_COR, and port 0 is contained at a sweep of delays
    after them. The inbound engine may withdraw port 0's waiting records, but a record already
    on offer must never change or leave the stream before it is taken, and no record may be
    taken twice or be one that no device sent."""
    tb = await _start(dut)
    await _open_msi_window(tb, MSI_BASE_32, MSI_BASE_32 + 0xFFF)
    port, other = 0, 1
    injectors = {number: ErrorInjector(tb.links[number], tb.model.ports[number].requester_id)
                 for number in (port, other)}
    watch = OfferWatch(tb)
    received = ReceiveWatch(tb, port)
    triggers = []
    tb.irq.random = random.Random(tb.seed + 5)
    tb.irq.ready_prob = 0.25
    sent = set()
    for step, delay in enumerate(OFFER_DELAYS):
        for number, injector in injectors.items():
            requester = _requester(tb, number)
            for index in range(3):
                data = 0xB0000 + (step << 8) + (number << 4) + index
                address = MSI_BASE_32 + 4 * index
                _msi(injector, address, data, requester)
                sent.add((IRQ_MSI, number, requester, address, data))
                if number == port:
                    injector.intx(index % 4, index != 1, requester_id=requester)
            if number == port:
                injector.message(MSG_ERR_COR, requester_id=requester)
        await ClockCycles(dut.clk, delay)
        triggers.append(await trigger(tb, port))
        await wait_contained(tb, port)
        await ClockCycles(dut.clk, 100)
        await request_release(tb, port)
        await wait_released(tb, port)
        await ClockCycles(dut.clk, 100)
    tb.irq.ready_prob = 1.0
    dut.irq_ready.value = 1
    await ClockCycles(dut.clk, 200)

    for cycle, before, after in watch.changed[:4]:
        tb.model.error(f"cycle {cycle}: record on offer {before} changed to {after} before it "
                       f"was taken")
    for cycle, before in watch.dropped[:4]:
        tb.model.error(f"cycle {cycle}: record on offer {before} left the stream before it was "
                       f"taken")
    msi = [tuple(record[1:]) for record in tb.irq.of_kind(IRQ_MSI)]
    unknown = [record for record in msi if record not in sent]
    repeated = {record for record in msi if msi.count(record) > 1}
    if unknown:
        tb.model.error(f"{len(unknown)} MSI records that no device sent, first {unknown[0]}")
    if repeated:
        tb.model.error(f"MSI records taken twice: {sorted(repeated)[:3]}")
    lost = [record for record in sent if record[1] == other and record not in msi]
    if lost:
        tb.model.error(f"{len(lost)} MSI records of the running port {other} lost")
    tb.log.info(f"{watch.offers} records offered, {len(msi)} MSI records taken of "
                f"{len(sent)} sent")

    # Interface, Link state: a TLP whose first beat is taken while link_disable_o is low is
    # handled normally, so every such ERR_COR is forwarded
    cor = [(cycle, disabled) for cycle, hdr, _, disabled in received.sops
           if hdr & 0xFF00_0000 == 0x3000_0000 and hdr >> 32 & 0xFF == MSG_ERR_COR]
    forwarded = [record for record in tb.irq.of_kind(IRQ_ERR_COR) if record[2] == port]
    before = [cycle for cycle, disabled in cor if not disabled]
    tb.log.info(f"triggers at {triggers}, link_disable_o rose at {tb.followers[port].rises}, "
                f"ERR_COR taken at {cor}, forwarded at {[record[0] for record in forwarded]}")
    if len(forwarded) != len(before):
        tb.model.error(f"{len(forwarded)} ERR_COR records of port {port} forwarded, "
                       f"{len(before)} ERR_COR taken with link_disable_o low")
    if watch.changed or watch.dropped:
        tb.log.info(f"first changes {watch.changed[:2]}, first drops {watch.dropped[:2]}")
    await _finish(tb)


@cocotb.test()
async def err_message_before_link_disable(dut):
    """ERR_FATAL and then eight ERR_COR back to back, each from its own requester ID. The
    ERR_FATAL contains the port, and link_disable_o rises while the ERR_CORs are arriving. Every
    ERR_COR taken before link_disable_o rose must be counted and forwarded, including the one
    taken in the cycle before the rise, and every later one counted in LATE_DROPPED only."""
    tb = await _start(dut)
    port = 0
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    requester = _requester(tb, port)
    watch = ReceiveWatch(tb, port)
    count_address = error_count_register(port, "MSG_ERR_COR")
    late_address = error_register(port, LATE_DROPPED)
    count_before, _ = await tb.apb.read(count_address)
    late_before, _ = await tb.apb.read(late_address)
    records_before = len(tb.irq.of_kind(IRQ_ERR_COR))

    injector.message(MSG_ERR_FATAL, requester_id=requester)
    for index in range(8):
        injector.message(MSG_ERR_COR, requester_id=requester | (index + 1))
    link = tb.links[port]
    await wait_for(tb, lambda: link.rx_current is None and not link.rx_beats, 2000,
                   "the nine messages taken")
    await wait_contained(tb, port)
    await ClockCycles(dut.clk, 200)

    taken = [(cycle, hdr >> 48 & 0xFFFF, hdr >> 32 & 0xFF, disabled)
             for cycle, hdr, _, disabled in watch.sops]
    cor = [entry for entry in taken if entry[2] == MSG_ERR_COR
           and entry[1] & 0xFF00 == requester]
    before = sorted(entry[1] for entry in cor if not entry[3])
    after = sorted(entry[1] for entry in cor if entry[3])
    tb.log.info(f"link_disable_o rose at {watch.disable_rise}, ERR_COR taken at "
                f"{[(cycle, hex(rid), disabled) for cycle, rid, _, disabled in cor]}")
    if len(cor) != 8 or watch.disable_rise is None:
        raise AssertionError(f"{len(cor)} ERR_COR seen, link_disable_o rise {watch.disable_rise}")
    if not any(cycle == watch.disable_rise - 1 for cycle, _, _, _ in cor):
        raise AssertionError("no ERR_COR was taken in the cycle before link_disable_o rose, so "
                             "the test missed its case")

    # Interface specification, Link state and Messages and interrupts: a TLP whose last beat is
    # received before link_disable_o rises is handled normally, and one received while it is
    # high is dropped and counted in LATE_DROPPED
    count, _ = await tb.apb.read(count_address)
    late, _ = await tb.apb.read(late_address)
    forwarded = sorted(record[3] for record in tb.irq.of_kind(IRQ_ERR_COR)[records_before:])
    if count - count_before != len(before):
        tb.model.error(f"MSG_ERR_COR counted {count - count_before} times, {len(before)} ERR_COR "
                       f"taken before link_disable_o rose")
    if forwarded != before:
        tb.model.error(f"IRQ_ERR_COR records from {[hex(rid) for rid in forwarded]}, expected "
                       f"from {[hex(rid) for rid in before]}")
    if late - late_before != len(after):
        tb.model.error(f"LATE_DROPPED counted {late - late_before}, {len(after)} ERR_COR taken "
                       f"while link_disable_o was high")
    await request_release(tb, port)
    await wait_released(tb, port)
    await _finish(tb)
