"""Peer-to-peer traffic between devices below different root ports."""

import cocotb
from cocotb.triggers import ClockCycles

from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from env.device import ErrorInjector, memory_bytes
from env.events import link_down
from env.link import FC_NONPOSTED, FC_POSTED
from env.testbench import Testbench, port_low_window, port_window
from model.config import Window
from model.inbound import split_problems
from model.ordering import ATTR_IDO, ATTR_RO
from model.peer import PEER_CPL_BUFFER, PEER_ENTRIES
from model.registers import (CTRL, CTRL_MPS_SHIFT, GLOBAL_DMA_LIMIT_HI, GLOBAL_DMA_LIMIT_LO,
                             counter_register, peer_enable_register, peer_weight_register,
                             port_register)

from .cocotb_inbound import CompletionCatcher
from .common import ReceiveWatch, address_in, settle_and_check, target_line
from .contain_common import (check_error_block, request_release, trigger, wait_contained,
                             wait_events, wait_for, wait_released)

TIMEOUT_TICKS = 8
HOST_MEMORY = 1 << 20

# Share of the egress port a source must get against the share its weight gives, over a window
# of at least WEIGHT_WINDOW TLPs while both sources are busy
WEIGHT_TOLERANCE = 0.03
WEIGHT_WINDOW = 256


def host_pattern(start, length):
    return bytes(((start + index) * 13 ^ 0x5A) & 0xFF for index in range(length))


async def peer_testbench(dut, grants=None, **settings):
    """Every port's windows and buses as the testbench sets them, every pair enabled, and a
    short completion timeout so that peer read timeouts come within the test."""
    tb = Testbench(dut)
    tb.model.containment.built = True
    tb.model.registers.peer_connected = True
    for port, grant in (grants or {}).items():
        tb.links[port].grant[FC_POSTED] = grant
        tb.devices[port].return_posted_credits = False
    settings.setdefault("timeout_ticks", TIMEOUT_TICKS)
    settings.setdefault("tick_prescaler", 0)
    await tb.start(**settings)
    _, error = await tb.apb.read(0x3004)
    if error:
        raise AssertionError("the port error and containment block is not built")
    tb.memory.write(0, host_pattern(0, HOST_MEMORY))
    for port in range(tb.build.ports):
        await set_mps(tb, port, 512)
    for source in range(tb.build.ports):
        await set_enable(tb, source, (1 << tb.build.ports) - 1)
    return tb


async def set_mps(tb, port, mps):
    regs = tb.model.registers
    value = regs._ctrl_value(tb.model.ports[port]) & ~(7 << CTRL_MPS_SHIFT)
    await tb.write_register(port_register(port, CTRL),
                            value | ((mps // 128).bit_length() - 1) << CTRL_MPS_SHIFT)


async def set_enable(tb, source, mask):
    await tb.write_register(peer_enable_register(source), mask)
    await tb.read_register(peer_enable_register(source))


def requester(tb, port, device=0, function=0):
    return (tb.devices[port].bus << 8) | (device << 3) | function


def injector(tb, port):
    return ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)


def peer_address(port, offset, low=False):
    return (port_low_window(port) if low else port_window(port))[0] + offset


class Credits:
    """Keeps a device inside the header and data credits its root port advertises, counted
    from what the port had released when this object was made."""

    DATA_LIMIT = 448

    def __init__(self, tb, port):
        self.tb = tb
        self.link = tb.links[port]
        self.sent = {cls: list(self.link.released[cls]) for cls in (FC_POSTED, FC_NONPOSTED)}

    def _room(self, cls, limit, data):
        sent = self.sent[cls]
        released = self.link.released[cls]
        return sent[0] - released[0] < limit and sent[1] + data - released[1] <= self.DATA_LIMIT

    async def room(self, cls, limit, data=0):
        await wait_for(self.tb, lambda: self._room(cls, limit, data), 40000,
                       f"receive credits of port {self.link.index}")
        self.sent[cls][0] += 1
        self.sent[cls][1] += data


async def write(tb, credits, source, address, data, tag=0, requester_id=None):
    await credits.room(FC_POSTED, 48, (len(data) + (address & 3) + 15) // 16)
    identifier = requester(tb, source) if requester_id is None else requester_id
    return injector(tb, source).memory_write(address, data, requester_id=identifier, tag=tag,
                                             kind="peer")


async def read(tb, credits, source, address, length, tag, requester_id=None):
    await credits.room(FC_NONPOSTED, 24)
    identifier = requester(tb, source) if requester_id is None else requester_id
    return injector(tb, source).memory_read(address, length, requester_id=identifier, tag=tag,
                                            kind="peer")


async def entry_of(tb, port, tag):
    """The peer read entry of a read just sent, once its last beat has been received."""
    def find():
        return next((entry for entry in tb.model.peer.entries[port] if entry.tag == tag
                     and entry.state == "waiting"), None)
    await wait_for(tb, lambda: find() is not None, 2000, f"peer read tag {tag} received")
    return find()


def delivered(tb, port, kind=None, source=None):
    return [(item, tlp, cycle) for item, tlp, cycle in tb.model.peer.delivered[port]
            if (kind is None or item.cls == kind) and (source is None or item.source == source)]


def links_drained(tb):
    return all(link.rx_current is None and not link.rx_beats for link in tb.links
               if link.link_up)


async def wait_peer_idle(tb, limit=60000):
    peer = tb.model.peer
    return await wait_for(tb, lambda: links_drained(tb) and not peer.pending()
                          and not peer.waiting(), limit,
                          "every peer TLP sent and every peer read ended")


async def finish(tb, error_block=True):
    await wait_peer_idle(tb)
    await tb.wait_idle(limit=100000)
    if error_block:
        await check_error_block(tb)
    await settle_and_check(tb)


def return_posted(tb, port, headers=64, data=1024):
    tb.devices[port].return_posted_credits = True
    tb.links[port].return_credits(FC_POSTED, headers, data)


@cocotb.test()
async def peer_write_basic(dut):
    """MWr from a device below port 0 to the windows of the other ports leave those ports
    unchanged, the lowest port wins where windows overlap, and an MWr to the device's own
    port's window is no peer request."""
    tb = await peer_testbench(dut)
    credits = Credits(tb, 0)
    sizes = (4, 64, 100, 256, 512)
    for index, size in enumerate(sizes):
        data = bytes((index * 31 + byte) & 0xFF for byte in range(size))
        await write(tb, credits, 0, peer_address(2, 0x1000 + 0x1000 * index + 4 * index), data,
                    tag=index)
    await write(tb, credits, 0, peer_address(2, 0x2000, low=True), b"\x11\x22\x33\x44")
    await write(tb, credits, 0, peer_address(1, 0x40), bytes(range(64)))
    await write(tb, credits, 0, peer_address(3, 0x7F0), bytes(range(16)))
    await wait_peer_idle(tb)
    got = delivered(tb, 2)
    if len(got) != len(sizes) + 1:
        tb.model.error(f"{len(got)} peer writes left port 2, {len(sizes) + 1} expected")

    # Port 3's window 1 moved over port 2's window 0: port 2 still takes the write
    regs = tb.model.registers
    base = peer_address(2, 0x10_0000)
    for address, value in regs.window_setup(3, 1, Window(True, base, base + 0xFFFF))[:4]:
        await tb.write_register(address, value)
    await write(tb, credits, 0, base + 0x100, bytes(range(32)))
    await wait_peer_idle(tb)
    if len(delivered(tb, 3)) != 1:
        tb.model.error("the overlapping window of port 3 took a write that port 2 decodes")

    # Port 0's own window with the DMA window shrunk below it: unsupported, nothing forwarded
    await tb.write_register(GLOBAL_DMA_LIMIT_LO, HOST_MEMORY - 0x1000)
    await tb.write_register(GLOBAL_DMA_LIMIT_HI, 0)
    injector(tb, 0).memory_write(peer_address(0, 0x3000), bytes(range(8)),
                                 requester_id=requester(tb, 0), kind="request")
    await ClockCycles(dut.clk, 400)
    await tb.read_register(counter_register(0, "decode_error"))
    await finish(tb)


@cocotb.test()
async def peer_read_basic(dut):
    """MRd from devices below port 0 to ports 1, 2 and 3 are forwarded unchanged, and their
    completions go back unchanged to port 0, chosen by the requester's bus."""
    tb = await peer_testbench(dut)
    credits = Credits(tb, 0)
    for port in (1, 2, 3):
        tb.devices[port].order = "fifo"
    reads = [(2, 0x1000, 4), (2, 0x2004, 64), (2, 0x3010, 256), (1, 0x4033, 1000),
             (3, 0x5000, 4096), (2, 0x6000, 128)]
    for tag, (target, offset, length) in enumerate(reads):
        await read(tb, credits, 0, peer_address(target, offset), length, tag)
    await read(tb, credits, 0, peer_address(2, 0x7000, low=True), 200, len(reads))
    await read(tb, credits, 0, peer_address(2, 0x8000), 64, 3, requester_id=requester(tb, 0, 5, 1))
    await wait_peer_idle(tb)

    total = sum(1 for _ in delivered(tb, 0, "completion"))
    if total < len(reads) + 2:
        tb.model.error(f"only {total} peer completions reached port 0")

    # Four slow reads more than the entries: at most PEER_ENTRIES are forwarded at once, and
    # the rest wait, not fail
    tb.devices[2].latency = 1500
    slow = PEER_ENTRIES + 4
    for tag in range(16, 16 + slow):
        await read(tb, credits, 0, peer_address(2, 0x10000 + 0x100 * tag), 64, tag)
    await wait_peer_idle(tb)
    forwarded = sorted(cycle for _, _, cycle in delivered(tb, 2, "nonposted"))[-slow:]
    first_waiting = forwarded[PEER_ENTRIES] - forwarded[0]
    if first_waiting < 1000:
        tb.model.error(f"slow peer read {PEER_ENTRIES + 1} left port 2 {first_waiting} cycles "
                       f"after the first, before any entry was free")
    await finish(tb)


@cocotb.test()
async def peer_read_reserve(dut):
    """DR-2: 16 KiB of peer reads from port 1 to a device on port 2 while port 1's posted head
    waits for credits, so its completions cannot leave. Port 2 keeps serving host reads and
    device writes, and every peer completion arrives once port 1 moves again."""
    tb = await peer_testbench(dut, grants={1: (1, 64)}, timeout_ticks=40)
    tb.devices[2].order = "fifo"
    tb.writer.write(address_in(1, 0x100), 1, awid=1)
    await wait_for(tb, lambda: tb.links[1].tx_tlp_count >= 1, 4000, "first host write on port 1")
    tb.writer.write(address_in(1, 0x200), 1, awid=1)
    await tb.writer.wait()

    credits = Credits(tb, 1)
    for tag in range(4):
        await read(tb, credits, 1, peer_address(2, 0x10000 * (tag + 1)), 4096, tag)

    # Port 2 must go on with its own traffic while port 1 is stuck
    await ClockCycles(dut.clk, 2000)
    events = [tb.read(address_in(2, 0x40000 + 0x400 * index), 4, arid=8 + index)
              for index in range(4)]
    device_writes = Credits(tb, 2)
    for index in range(4):
        await device_writes.room(FC_POSTED, 48, 16)
        injector(tb, 2).memory_write(0x8000 + 0x100 * index, host_pattern(0x9000, 256),
                                     requester_id=requester(tb, 2), kind="dma")
    start = tb.cycle
    await wait_events(tb, events, limit=6000)
    await wait_for(tb, lambda: all(tb.memory.read(0x8000 + 0x100 * index, 256)
                                   == host_pattern(0x9000, 256) for index in range(4)),
                   6000, "device writes of port 2 in host memory")
    tb.log.info(f"port 2 host reads answered {tb.cycle - start} cycles after the stall began")
    if tb.links[1].tx_tlp_count > 1:
        tb.model.error("port 1 sent TLPs while its posted head had no credits")

    return_posted(tb, 1)
    await finish(tb)


class ReadyWatch:
    """Cycles in which a port's receive stream offered a beat with rx_ready_o low."""

    def __init__(self, tb, ports):
        self.links = {port: tb.links[port] for port in ports}
        self.stalled = {port: 0 for port in ports}
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        for port, link in self.links.items():
            if int(link.sig["rx_valid"].value) and not int(link.sig["rx_ready"].value):
                self.stalled[port] += 1


CROSS_READS = 24
CROSS_LATENCY = 100

# Each direction forwards one 4 KiB read at a time, which holds its reservation for the
# device's latency, 64 completions at one every other cycle and the router's hold, about 300
# cycles, so 24 reads take about 7,000 cycles
CROSS_LIMIT = 20000


@cocotb.test()
async def crossed_peer_reads(dut):
    """The devices below ports 0 and 1 each send 24 MRds of 4 KiB to the other port's window,
    interleaved and within their non-posted credits, and answer every read after 100 cycles.
    Each read fills its requester port's peer completion buffer, so one read per direction is
    forwarded at a time, and the completions that free a reservation must pass the peer reads
    waiting on the same receive stream. Every read returns all its data without a timeout, and
    a host read and a device write of each port are answered while the reads wait."""
    tb = await peer_testbench(dut, timeout_ticks=64)
    ports = (0, 1)
    for port in ports:
        tb.devices[port].latency = CROSS_LATENCY
        tb.devices[port].order = "fifo"
    credits = {port: Credits(tb, port) for port in ports}
    watch = ReadyWatch(tb, ports)
    start = tb.cycle
    events = []
    for tag in range(CROSS_READS):
        for source in ports:
            await read(tb, credits[source], source,
                       peer_address(1 - source, 0x100000 + 0x1000 * tag), 4096, tag)
        if tag == 4:
            for port in ports:
                events.append(tb.read(address_in(port, 0x2000 * port), 4, arid=8 + port))
                await credits[port].room(FC_POSTED, 48, 4)
                injector(tb, port).memory_write(0x8000 + 0x100 * port, host_pattern(0x9000, 64),
                                                requester_id=requester(tb, port), kind="dma")
        await ClockCycles(dut.clk, 8)

    # Host traffic of both ports beside the waiting reads
    await wait_events(tb, events, limit=4000)
    await wait_for(tb, lambda: all(tb.memory.read(0x8000 + 0x100 * port, 64)
                                   == host_pattern(0x9000, 64) for port in ports), 4000,
                   "device writes of ports 0 and 1 in host memory")

    def open_reads():
        return [entry for port in ports for entry in tb.model.peer.entries[port]
                if entry.state in ("waiting", "answering")]

    # A read ends when its last completion is received, and returns once that has left
    await wait_for(tb, lambda: not open_reads() and not tb.model.peer.pending(),
                   CROSS_LIMIT - (tb.cycle - start), "every peer read returned")
    if open_reads() or tb.model.peer.pending():
        raise AssertionError(f"{len(open_reads())} of {2 * CROSS_READS} peer reads still open "
                             f"and {len(tb.model.peer.pending())} peer TLPs not sent "
                             f"{tb.cycle - start} cycles after the first, receive stream held "
                             f"with a beat on offer for {watch.stalled} cycles")
    for source in ports:
        got = {}
        for item, tlp, _ in delivered(tb, source, "completion"):
            if item.source == "router" or int(tlp.status) != int(CplStatus.SC):
                tb.model.error(f"peer read tag {tlp.tag} of port {source} answered with status "
                               f"{int(tlp.status)} by {item.source}")
            elif tlp.has_data():
                got[tlp.tag] = got.get(tlp.tag, 0) + len(tlp.data)
        short = [tag for tag in range(CROSS_READS) if got.get(tag, 0) != 4096]
        if short:
            tb.model.error(f"peer reads of port {source} with tags {short} did not return "
                           f"4096 bytes: {[got.get(tag, 0) for tag in short]}")
    tb.log.info(f"{2 * CROSS_READS} peer reads done in {tb.cycle - start} cycles, receive "
                f"stream held with a beat on offer for {watch.stalled} cycles")
    await finish(tb)


@cocotb.test()
async def peer_read_target_dies(dut):
    """DR-16: a peer read that its target never answers gets CA for the bytes still to come
    within one tick of the timeout, and one whose target port is contained gets UR. A late
    completion for a timed-out read is dropped at the completing port."""
    tb = await peer_testbench(dut)
    credits = Credits(tb, 0)
    period = tb.model.ports[0].tick_period(tb.build)
    late = (TIMEOUT_TICKS + 2) * period + 1000
    own = tb.model.ports[2].requester_id

    def plan(request, serial):
        if int(request.requester_id) == own:
            return None
        return {0: {"kind": "drop"}, 1: {"kind": "stop", "keep": 2},
                2: {"kind": "late", "delay": late}}.get(serial)

    tb.devices[2].fault_plan = plan
    tb.devices[2].order = "fifo"
    await read(tb, credits, 0, peer_address(2, 0x1000), 256, 1)
    await read(tb, credits, 0, peer_address(2, 0x2020), 512, 2)
    await read(tb, credits, 0, peer_address(2, 0x3000), 64, 3)
    await wait_for(tb, lambda: len([entry for entry in tb.model.peer.entries[0]
                                    if getattr(entry, "timed_out", None)]) == 3,
                   (TIMEOUT_TICKS + 4) * period, "timeout answers of three peer reads")
    answers = {tlp.tag: tlp for item, tlp, _ in delivered(tb, 0, "completion")
               if item.source == "router"}
    for tag, remaining in ((1, 256), (2, 512 - 2 * 64 + 0x20), (3, 64)):
        tlp = answers.get(tag)
        if tlp is None:
            tb.model.error(f"no timeout answer for peer read tag {tag}")
        elif int(tlp.status) != int(CplStatus.CA) or (tlp.byte_count or 4096) != remaining:
            tb.model.error(f"timeout answer for tag {tag}: status {int(tlp.status)} Byte Count "
                           f"{tlp.byte_count}, CA and {remaining} expected")
    before = tb.model.registers.counters[2]["unexpected"]
    await wait_for(tb, lambda: tb.devices[2].idle(), late + 2000, "late completion sent")
    await ClockCycles(dut.clk, 100)
    if tb.model.registers.counters[2]["unexpected"] != before + 1:
        tb.model.error("the late completion was not counted as unexpected at port 2")
    await tb.read_register(counter_register(2, "unexpected"))

    # Target contained with a read outstanding
    tb.devices[3].latency = 3000
    await read(tb, credits, 0, peer_address(3, 0x4000), 1024, 4)
    entry = await entry_of(tb, 0, 4)
    await wait_for(tb, lambda: entry.tx_cycle is not None, 2000, "peer read on port 3")
    await ClockCycles(dut.clk, 100)
    triggered = await trigger(tb, 3)
    await wait_for(tb, lambda: entry.state == "quarantined", 4000, "UR answer to the read")
    answer = [(tlp, cycle) for item, tlp, cycle in delivered(tb, 0, "completion")
              if item.entry is entry]
    if answer:
        tlp, cycle = answer[-1]
        tb.log.info(f"UR answer {cycle - triggered} cycles after the trigger of port 3")
        if int(tlp.status) != int(CplStatus.UR) or (tlp.byte_count or 4096) != 1024:
            tb.model.error(f"answer to the read of a contained target: status "
                           f"{int(tlp.status)} Byte Count {tlp.byte_count}, UR and 1024 "
                           f"expected")
        if cycle - triggered > 256:
            tb.model.error(f"UR answer {cycle - triggered} cycles after the trigger")
    await wait_contained(tb, 3)
    await request_release(tb, 3)
    await wait_released(tb, 3)
    await finish(tb, error_block=False)


@cocotb.test()
async def peer_write_then_host_read(dut):
    """DR-17: a host read's completion on port 0 waits until an earlier peer-bound write of
    port 0's device has entered port 2's posted merge. Port 2 has no posted credits left, and a
    512-byte peer write of port 1 holds its peer input, because a TLP leaves whole."""
    tb = await peer_testbench(dut, grants={2: (1, 64)}, timeout_ticks=40)
    tb.writer.write(address_in(2, 0x100), 1, awid=1)
    await wait_for(tb, lambda: tb.links[2].tx_tlp_count >= 1, 4000, "host write on port 2")
    await tb.writer.wait()
    await write(tb, Credits(tb, 1), 1, peer_address(2, 0x800), bytes(range(256)) * 2)
    await ClockCycles(dut.clk, 100)

    device = tb.devices[0]
    device.latency = 400
    credits = Credits(tb, 0)
    event = tb.read(address_in(0, 0x1000), 2, arid=7)
    await wait_for(tb, lambda: tb.model.port_models[0].open, 2000, "host read issued")
    await write(tb, credits, 0, peer_address(2, 0x1000), bytes(range(64)))
    piece = tb.model.port_models[0].open[0]
    await wait_for(tb, lambda: piece.final_rx_cycle >= 0, 2000, "completion of the host read")
    await ClockCycles(dut.clk, 1500)
    if event.is_set():
        tb.model.error("host read returned while an earlier peer write of its port waited for "
                       "the egress port's posted merge")
    released = tb.cycle
    return_posted(tb, 2)
    await wait_events(tb, [event], limit=4000)
    await wait_for(tb, lambda: delivered(tb, 2, "posted", source=0), 4000,
                   "the peer write of port 0 on port 2")
    sent = [cycle for _, _, cycle in delivered(tb, 2, "posted", source=0)]
    answer = tb.model.last_answered.get(7)
    if answer is None or answer < released:
        tb.model.error(f"host read answered at cycle {answer}, before port 2 got the credits "
                       f"that let the peer write into its posted merge at cycle {released}")
    tb.log.info(f"peer write left {sent[0] - released if sent else None} cycles and the host "
                f"read returned {answer - released if answer else None} cycles after credits")

    # Without a waiting write ahead of it the host read is not held
    event = tb.read(address_in(0, 0x2000), 2, arid=7)
    await wait_events(tb, [event], limit=2000)
    await finish(tb)


def _read_with(tb, source, address, length, tag, attr):
    read = Tlp()
    read.fmt_type = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
    read.requester_id = PcieId.from_int(requester(tb, source))
    read.tag = tag
    read.attr = attr
    read.set_addr_be(address, length)
    injector(tb, source)._send_tlp("peer" if address >> 32 else "dma", read,
                                   f"MRd tag {tag} attr {attr}")
    return read


def _tags_out(tb, port, kind, tags):
    return {tlp.tag for _, tlp, _ in delivered(tb, port, kind)} & set(tags)


@cocotb.test()
async def peer_ro_ido(dut):
    """Posted writes that wait for credits on ports 1, 2 and 3. Peer reads with IDO pass the
    host write waiting on port 2, and their completions pass the one waiting on port 1 with IDO
    or RO, as does a device read's completion with IDO past a peer write waiting on port 3. A
    plain peer read and its completion wait behind both writes."""
    tb = await peer_testbench(dut, grants={1: (1, 64), 2: (1, 64), 3: (1, 64)},
                              timeout_ticks=40)
    tb.model.containment.accept_completions = True
    for port in (1, 2):
        tb.writer.write(address_in(port, 0x100), 1, awid=port)
        await wait_for(tb, lambda: tb.links[port].tx_tlp_count >= 1, 4000,
                       f"first host write on port {port}")
        tb.writer.write(address_in(port, 0x200), 1, awid=port)
    await tb.writer.wait()
    credits = Credits(tb, 0)
    await write(tb, credits, 0, peer_address(3, 0x1000), bytes(range(64)))
    await wait_for(tb, lambda: delivered(tb, 3, "posted"), 4000, "first peer write on port 3")
    await write(tb, credits, 0, peer_address(3, 0x2000), bytes(range(256)) * 2)
    await ClockCycles(dut.clk, 400)
    posted = {port: len(tb.devices[port].posted) for port in (1, 2, 3)}

    # IDO, and RO with IDO, from port 1 to port 2, then a plain read
    for tag, attr in ((1, ATTR_IDO), (2, ATTR_RO | ATTR_IDO)):
        _read_with(tb, 1, peer_address(2, 0x1000 * tag), 256, tag, attr)
    await wait_for(tb, lambda: _tags_out(tb, 2, "nonposted", (1, 2)) == {1, 2}, 4000,
                   "IDO peer reads past the host write waiting on port 2")
    await wait_for(tb, lambda: _tags_out(tb, 1, "completion", (1, 2)) == {1, 2}, 4000,
                   "IDO and RO completions past the host write waiting on port 1")
    _read_with(tb, 1, peer_address(2, 0x4000), 256, 3, 0)

    # A device read of port 3 with IDO: its Completer ID has no write waiting on port 3
    catcher = CompletionCatcher(3)
    tb.links[3].listeners.append(catcher)
    host_read = _read_with(tb, 3, 0x3000, 256, 9, ATTR_IDO)
    await wait_for(tb, lambda: 9 in catcher.by_tag, 4000,
                   "IDO completion past the peer write waiting on port 3")
    await ClockCycles(dut.clk, 1000)
    for port in (1, 2, 3):
        if len(tb.devices[port].posted) != posted[port]:
            tb.model.error(f"port {port} sent a posted TLP without posted credits")
    if _tags_out(tb, 2, "nonposted", (3,)):
        tb.model.error("a peer read without IDO passed the host write waiting on port 2")

    # Port 2 first, so the plain read's completion reaches port 1 while its write still waits
    return_posted(tb, 2)
    await wait_for(tb, lambda: _tags_out(tb, 2, "nonposted", (3,)), 4000,
                   "plain peer read on port 2 after its write")
    await ClockCycles(dut.clk, 1000)
    if _tags_out(tb, 1, "completion", (3,)):
        tb.model.error("a peer completion without RO or IDO passed the host write waiting on "
                       "port 1")
    return_posted(tb, 1)
    return_posted(tb, 3)
    await wait_for(tb, lambda: _tags_out(tb, 1, "completion", (3,)), 4000,
                   "plain peer completion after the write on port 1")
    for problem in split_problems(host_read, catcher.by_tag.get(9, []), 64, 512,
                                  lambda byte: host_pattern(byte, 1)[0]):
        tb.model.error(problem)
    await finish(tb)


@cocotb.test()
async def peer_disabled_ur(dut):
    """A pair disabled in PEER_ENABLE: the read gets UR from its own port, the write is dropped
    and counted, and the pair enabled again forwards."""
    tb = await peer_testbench(dut)
    credits = Credits(tb, 0)
    await set_enable(tb, 0, 0b1010)
    issued = tb.dma.issued[0]
    await read(tb, credits, 0, peer_address(2, 0x1000), 100, 9)
    await write(tb, credits, 0, peer_address(2, 0x2000), bytes(range(32)))
    await read(tb, credits, 0, peer_address(1, 0x1000), 64, 10)
    await wait_peer_idle(tb)
    await ClockCycles(dut.clk, 200)
    if tb.dma.issued[0] != issued:
        tb.model.error("a request to a disabled pair reached the DMA master")
    if delivered(tb, 2):
        tb.model.error("port 2 sent a TLP of a disabled pair")
    await tb.read_register(counter_register(0, "decode_error"))

    await set_enable(tb, 0, 0b1110)
    await write(tb, credits, 0, peer_address(2, 0x3000), bytes(range(32)))
    await wait_peer_idle(tb)
    await finish(tb)


async def _flood(tb, source, egress, count, size=32):
    credits = Credits(tb, source)
    for index in range(count):
        await write(tb, credits, source, peer_address(egress, 0x10000 * source + size * index),
                    bytes((source + index + byte) & 0xFF for byte in range(size)))


async def _weighted_share(tb, weights):
    """Both sources flood port 2 while it takes a beat in half the cycles. Returns the share
    of source 1 while both were busy and the number of TLPs it was taken over."""
    egress = 2
    value = tb.model.registers.peer_weight_reset()
    for source, weight in weights.items():
        value = (value & ~(0xF << (4 * source))) | (weight << (4 * source))
    await tb.write_register(peer_weight_register(egress), value)
    await tb.read_register(peer_weight_register(egress))
    tb.links[egress].tx_ready_prob = 0.5
    first = len(delivered(tb, egress))
    count = 480
    tasks = [cocotb.start_soon(_flood(tb, source, egress, count)) for source in weights]
    for task in tasks:
        await task
    await wait_peer_idle(tb)
    tb.links[egress].tx_ready_prob = 1.0
    order = [item.source for item, _, _ in delivered(tb, egress)[first:]]

    # The window ends when either source has sent its last write
    end = min(max(index for index, source in enumerate(order) if source == which)
              for which in weights)
    window = order[16:end]
    share = sum(1 for source in window if source == 1) / max(len(window), 1)
    return share, len(window)


@cocotb.test()
async def peer_weights(dut):
    """Two busy sources into one egress port get the shares of their PEER_WEIGHT fields."""
    tb = await peer_testbench(dut)
    for weights, expected in (({0: 1, 1: 7}, 7 / 8), ({0: 1, 1: 1}, 1 / 2),
                              ({0: 3, 1: 0}, 1 / 4)):
        share, length = await _weighted_share(tb, weights)
        tb.log.info(f"weights {weights}: source 1 got {share:.3f} of {length} TLPs, "
                    f"{expected:.3f} expected")
        if length < WEIGHT_WINDOW:
            tb.model.error(f"weights {weights}: both sources busy for only {length} TLPs")
        if abs(share - expected) > WEIGHT_TOLERANCE:
            tb.model.error(f"weights {weights}: source 1 got {share:.3f} of {length} TLPs, "
                           f"{expected:.3f} expected within {WEIGHT_TOLERANCE}")
    await finish(tb)


class FirstBeat:
    """Stamps a TLP with the cycle its first beat was taken on the receive stream."""

    def __init__(self, tb, port, tlp):
        self.link = tb.links[port]
        self.tlp = tlp
        self.start = self.link.rx_beat_count
        self.queued = len(self.link.rx_beats) + (self.link.rx_current is not None)
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        if getattr(self.tlp, "sop_cycle", None) is None \
                and self.link.rx_beat_count > self.start + self.queued - self.beats():
            self.tlp.sop_cycle = cycle

    def beats(self):
        return max(1, (len(self.tlp.data) + self.link.data_bits // 8 - 1)
                   // (self.link.data_bits // 8))


@cocotb.test()
async def peer_contained_source(dut):
    """TLPs of a contained source are dropped whole, including one that started before the
    trigger and one whose tail comes after release, while another source's write to the same
    port goes through."""
    tb = await peer_testbench(dut)
    tb.followers[0].enabled = False
    credits = Credits(tb, 0)
    other = Credits(tb, 1)

    # A slow 512-byte write cut by the trigger
    tb.links[0].rx_rate = 0.05
    injected = await write(tb, credits, 0, peer_address(2, 0x1000), bytes(range(256)) * 2)
    FirstBeat(tb, 0, injected.tlp)
    await wait_for(tb, lambda: getattr(injected.tlp, "sop_cycle", None) is not None, 2000,
                   "first beat of the slow write")
    await ClockCycles(tb.dut.clk, 40)
    await trigger(tb, 0)
    await wait_for(tb, lambda: tb.links[0].rx_current is None and not tb.links[0].rx_beats,
                   4000, "tail of the write cut by the trigger")

    # Writes while contained, one of them slow enough to end after the release
    tb.links[0].rx_rate = 1.0
    await write(tb, credits, 0, peer_address(2, 0x2000), bytes(range(64)))
    await write(tb, credits, 1, peer_address(2, 0x3000), bytes(range(64)))
    await wait_contained(tb, 0)
    tb.links[0].rx_rate = 0.01
    tail = await write(tb, credits, 0, peer_address(2, 0x4000), bytes(range(256)) * 2)
    FirstBeat(tb, 0, tail.tlp)
    await wait_for(tb, lambda: getattr(tail.tlp, "sop_cycle", None) is not None, 2000,
                   "first beat of the write across the release")
    await request_release(tb, 0)
    await wait_for(tb, lambda: tb.model.containment.current(0) is None, 20000,
                   "release of port 0")
    await wait_for(tb, lambda: tb.links[0].rx_current is None and not tb.links[0].rx_beats,
                   4000, "tail of the write after release")
    tb.links[0].rx_rate = 1.0

    # The pair works again after release
    await write(tb, credits, 0, peer_address(2, 0x5000), bytes(range(64)))
    await write(tb, other, 1, peer_address(2, 0x6000), bytes(range(64)))
    await wait_peer_idle(tb)
    from_zero = [tlp.address for _, tlp, _ in delivered(tb, 2, source=0)]
    wanted = peer_address(2, 0x5000)
    if from_zero != [wanted]:
        tb.model.error(f"port 2 sent writes of port 0 to {[hex(a) for a in from_zero]}, only "
                       f"{wanted:#x} expected")
    if len(delivered(tb, 2, source=1)) != 2:
        tb.model.error("port 1's writes did not all reach port 2")
    await finish(tb, error_block=False)


@cocotb.test()
async def peer_unexpected_cpl(dut):
    """Completions for a requester below port 0 that match no peer read entry are dropped
    whole at port 2 and counted there, and the entry they missed keeps waiting for its own."""
    tb = await peer_testbench(dut, timeout_ticks=400)
    credits = Credits(tb, 0)
    own = tb.model.ports[2].requester_id
    tb.devices[2].fault_plan = lambda request, serial: (
        {"kind": "drop"} if int(request.requester_id) != own else None)
    await read(tb, credits, 0, peer_address(2, 0x1040), 128, 6)
    entry = await entry_of(tb, 0, 6)
    await wait_for(tb, lambda: entry.tx_cycle is not None, 2000, "peer read on port 2")
    request = entry.request

    def completion(tag=6, byte_count=128, lower=0x40, data=None, requester_id=None):
        cpl = Tlp()
        cpl.fmt_type = TlpType.CPL_DATA
        cpl.completer_id = PcieId(tb.devices[2].bus, 0, 0)
        cpl.requester_id = PcieId.from_int(requester(tb, 0) if requester_id is None
                                           else requester_id)
        cpl.tag = tag
        cpl.byte_count = byte_count
        cpl.lower_address = lower
        cpl.set_data(data if data is not None else memory_bytes(2, request.address, 64))
        return cpl

    link = tb.links[2]
    link.send(completion(tag=7))
    link.send(completion(byte_count=100))
    link.send(completion(lower=0x44))
    link.send(completion(requester_id=requester(tb, 0, 3)))
    link.send(completion(requester_id=0x0900))
    await ClockCycles(dut.clk, 300)
    if delivered(tb, 0, "completion"):
        tb.model.error("port 0 sent a completion that matched no peer read entry")
    await tb.read_register(counter_register(2, "unexpected"))
    await tb.read_register(counter_register(0, "unexpected"))

    # The entry still takes its own completions
    link.send(completion())
    second = completion(byte_count=64, lower=0x00,
                        data=memory_bytes(2, request.address + 64, 64))
    link.send(second)
    await wait_peer_idle(tb)
    if len(delivered(tb, 0, "completion")) != 2:
        tb.model.error("the entry's own completions did not both reach port 0")
    await finish(tb)



class StallMonitor:
    """Longest run of cycles in which a port's receive stream offers a beat that rx_ready_o
    refuses, and the total of such cycles."""

    def __init__(self, tb, ports):
        self.tb = tb
        self.ports = ports
        self.run = {port: 0 for port in ports}
        self.longest = {port: 0 for port in ports}
        self.total = {port: 0 for port in ports}
        # Ahead of the link samplers, so the valid bit is the one driven in this cycle
        tb.clock.samplers.insert(0, self.step)

    def step(self, cycle):
        for port in self.ports:
            link = self.tb.links[port]
            if link.rx_valid_now and not int(link.sig["rx_ready"].value):
                self.run[port] += 1
                self.total[port] += 1
                self.longest[port] = max(self.longest[port], self.run[port])
            else:
                self.run[port] = 0


# The router forwards a completion of n beats in n + 1 cycles and the parser queues four peer
# completion beats, so a stream whose peer reads never stop it refuses a beat for a few cycles
# at a time. The limit is far above that and far below a stall that waits for a peer read.
PEER_STALL_LIMIT = 64


@cocotb.test()
async def peer_reads_both_ways(dut):
    """Devices below ports 0 and 1 each send 24 peer reads of 4 KiB to the other port, within
    their non-posted credits, while both ports carry host reads and device writes. One 4 KiB
    read fills its requester's peer completion buffer, so the rest wait. The completions and
    posted requests that free it must pass them on both receive streams, and every read must
    return its data from its target."""
    tb = await peer_testbench(dut, timeout_ticks=40)
    ports = (0, 1)
    count = 24
    for port in ports:
        tb.devices[port].latency = 100
        tb.devices[port].order = "fifo"
    credits = {port: Credits(tb, port) for port in ports}
    stalls = StallMonitor(tb, ports)
    first = {port: len(delivered(tb, port, "completion")) for port in ports}

    async def reads(source):
        for tag in range(count):
            await read(tb, credits[source], source,
                       peer_address(1 - source, 0x100000 + 0x1000 * tag), 4096, tag)

    # Host reads and device writes of both ports while the peer reads wait
    async def host_traffic(port):
        events = []
        for index in range(8):
            await ClockCycles(dut.clk, 300)
            start = tb.cycle
            event = tb.read(address_in(port, 0x40000 + 0x400 * index), 4, arid=8 + 4 * port
                            + (index & 3))
            address = 0x8000 + 0x2000 * port + 0x100 * index
            await credits[port].room(FC_POSTED, 48, 16)
            injector(tb, port).memory_write(address, host_pattern(address, 256),
                                            requester_id=requester(tb, port), kind="dma")
            if not await wait_events(tb, [event], limit=2000):
                raise AssertionError(f"host read {index} of port {port} not answered within "
                                     f"2000 cycles while peer reads waited, rx_ready_o refused "
                                     f"a beat in {stalls.total[port]} cycles, "
                                     f"{stalls.longest[port]} in a row")
            events.append(tb.cycle - start)
        tb.log.info(f"port {port}: host reads answered after {events} cycles")

    tasks = [cocotb.start_soon(stream(port)) for port in ports
             for stream in (reads, host_traffic)]
    for task in tasks:
        await task
    if not await wait_peer_idle(tb, limit=20000):
        raise AssertionError("peer reads in both directions did not all end")
    for port in ports:
        tb.log.info(f"port {port}: rx_ready_o refused a beat in {stalls.total[port]} cycles, "
                    f"longest run {stalls.longest[port]}")
        if stalls.longest[port] > PEER_STALL_LIMIT:
            tb.model.error(f"port {port}: rx_ready_o refused a beat for {stalls.longest[port]} "
                           f"cycles in a row while peer reads waited")
        returned = [tlp for item, tlp, _ in delivered(tb, port, "completion")[first[port]:]]
        answered = [tlp.tag for tlp in returned if int(tlp.status) != int(CplStatus.SC)]
        if answered:
            tb.model.error(f"port {port}: peer reads with tags {sorted(set(answered))} were "
                           f"answered with an error status")
        payload = sum(len(tlp.data or b"") for tlp in returned
                      if int(tlp.status) == int(CplStatus.SC))
        if payload != count * 4096:
            tb.model.error(f"port {port}: {payload} bytes of peer read data returned, "
                           f"{count * 4096} expected")
        for index in range(8):
            address = 0x8000 + 0x2000 * port + 0x100 * index
            if tb.memory.read(address, 256) != host_pattern(address, 256):
                tb.model.error(f"device write {index} of port {port} missing in host memory")
    await finish(tb)

# Peer throughput at 2 us of target latency. Writes are bound by the links. A read holds its
# entry and its reservation in the requester port's peer completion buffer for the target
# latency and about 50 cycles of forwarding, so n reads of b bytes move n * b bytes per
# PEER_LATENCY + 50 cycles, with n the smaller of the entries and the reads the buffer holds.
PEER_LATENCY = 1066
PEER_READ_OVERHEAD = 50
LINK_SHARE = 31.5 / 34.1

# The read figure is an estimate of the design, so a measurement within this share of it passes
PEER_READ_TOLERANCE = 0.9


def _middle_rate(events):
    """Payload bytes per cycle over the middle half of (cycle, bytes) events."""
    events = sorted(events)
    total = sum(size for _, size in events)
    moved = 0
    begin = end = None
    for cycle, size in events:
        moved += size
        if begin is None and moved >= total // 4:
            begin = (cycle, moved)
        if end is None and moved >= 3 * total // 4:
            end = (cycle, moved)
    if begin is None or end is None or end[0] <= begin[0]:
        return 0.0
    return (end[1] - begin[1]) / (end[0] - begin[0])


async def _peer_write_stream(tb, source, egress, count, size):
    credits = Credits(tb, source)
    for index in range(count):
        await write(tb, credits, source, peer_address(egress, 0x100000 + size * index),
                    bytes((index + byte) & 0xFF for byte in range(size)), tag=index & 0xFF)


async def _peer_read_stream(tb, source, target, count, size, window):
    """Aligned reads of `size` bytes kept `window` deep, each ended by its last completion
    leaving the source port."""
    credits = Credits(tb, source)

    def ended():
        return sum(1 for _, tlp, _ in delivered(tb, source, "completion")
                   if (tlp.byte_count or 4096) == tlp.length * 4)

    first = ended()
    for index in range(count):
        await wait_for(tb, lambda: index - (ended() - first) < window, 40000,
                       f"peer read {index} inside the window of {window}")
        await read(tb, credits, source, peer_address(target, 0x200000 + size * index), size,
                   tag=index & 0xFF)


def _reads_fit(build, size):
    """Aligned reads of `size` bytes that the reservation rule of the peer completion buffer
    holds at once (payload DWs by beat, plus one line per 64-byte block)."""
    lines = PEER_CPL_BUFFER // build.beat_bytes
    dws = size // 4
    blocks = -(-size // 64)
    fit = 0
    while (fit + 1) * dws // (build.beat_bytes // 4) + (fit + 1) * blocks <= lines:
        fit += 1
    return fit


async def _peer_read_share(tb, source, target, size):
    # Completions come in rounds of the reads held, so the middle half spans a whole number of
    # rounds, five or more
    fit = _reads_fit(tb.build, size)
    held = min(fit, PEER_ENTRIES)
    count = max(160, 10 * held)
    first = len(delivered(tb, source, "completion"))
    await _peer_read_stream(tb, source, target, count, size, 2 * PEER_ENTRIES)
    await wait_peer_idle(tb)
    completions = [(cycle, tlp.length * 4)
                   for _, tlp, cycle in delivered(tb, source, "completion")[first:]]
    rate = _middle_rate(completions)
    limit = {PEER_ENTRIES: "both"}.get(fit, "table" if fit > PEER_ENTRIES else "reservation")
    figure = held * size / (PEER_LATENCY + PEER_READ_OVERHEAD)
    target_line(tb, f"peer_read_throughput_{size}", f"{rate:.2f} bytes per cycle "
                f"({100 * rate / tb.build.beat_bytes:.1f}% of the data path, {count} reads of "
                f"{size} bytes at {PEER_LATENCY} cycles of target latency)",
                f"specification about {figure:.2f} bytes per cycle, {held} reads ({limit})")
    if rate < PEER_READ_TOLERANCE * figure:
        tb.model.error(f"peer reads of {size} bytes: {rate:.2f} bytes per cycle against about "
                       f"{figure:.2f}")


@cocotb.test()
async def peer_throughput(dut):
    """Peer writes and peer reads between two ports at 2 us of target latency."""
    tb = await peer_testbench(dut, timeout_ticks=40)
    source, target = 0, 1
    for device in tb.devices:
        device.latency = PEER_LATENCY
        device.split = "rcb"
        device.order = "fifo"

    # Writes of MPS bytes, fed by the source device as fast as its credits allow
    first = len(delivered(tb, target, "posted"))
    await _peer_write_stream(tb, source, target, 600, 512)
    await wait_peer_idle(tb)
    writes = [(cycle, tlp.length * 4) for _, tlp, cycle in delivered(tb, target, "posted")[first:]]
    share = _middle_rate(writes) / tb.build.beat_bytes
    target_line(tb, "peer_write_throughput", f"{100 * share:.1f}% of the data path "
                f"({len(writes)} MWr of 512 bytes from port {source} to port {target})",
                f">= {100 * LINK_SHARE:.1f}%, the link")
    if share < LINK_SHARE:
        tb.model.error(f"peer writes: {100 * share:.1f}% of the data path")

    for size in (512, 256, 128):
        await _peer_read_share(tb, source, target, size)
    await finish(tb)


@cocotb.test()
async def read_taken_after_link_down(dut):
    """A device read waits on port 0's receive stream behind peer writes that port 1 has no
    posted credits for, and port 0's link falls. Link down contains the port, the router drops
    the waiting writes and the read is taken with the link still down, so it belongs to the old
    link and is dropped. Its release must never be reported, the port must be released once
    every TLP of the old link has released its credits, and a read of the new link must then
    return its header credit."""
    tb = await peer_testbench(dut, grants={1: (1, 64)})
    tb.model.containment.accept_completions = True
    port = 0
    link = tb.links[port]
    log = ReceiveWatch(tb, port, release="nonposted")
    catcher = CompletionCatcher(port)
    link.listeners.append(catcher)
    credits = Credits(tb, port)

    def drained():
        return link.rx_current is None and not link.rx_beats

    # Port 1 sends the first write on its one posted credit, and the rest back up into port 0
    for index in range(40):
        size = 64 if index == 0 else 512 if index < 3 else 32
        await write(tb, credits, port, peer_address(1, 0x1000 * index), bytes(range(size))
                    if size < 256 else bytes(range(256)) * 2)
        if not await wait_for(tb, drained, 4000, f"peer write {index} taken"):
            raise AssertionError(f"peer write {index} was cut by rx_ready_o")
        await ClockCycles(dut.clk, 40)
        if not int(link.sig["rx_ready"].value):
            break
    else:
        raise AssertionError("rx_ready_o of port 0 never fell behind the waiting peer writes")
    tb.log.info(f"rx_ready_o low after {index + 1} peer writes")

    # A device read offered while rx_ready_o is low, then link down
    read_tlp = injector(tb, port).memory_read(0x2000, 64, requester_id=requester(tb, port),
                                              tag=5)
    await ClockCycles(dut.clk, 40)
    if link.rx_current is None or not link.rx_current.sop or int(link.sig["rx_ready"].value):
        raise AssertionError("the device read is not waiting on the receive stream")
    fall = tb.cycle
    link_down(tb, port)

    # The write at the head of the router has begun to enter port 1, so port 1 needs credits
    # before the router can drop the contained port's writes behind it
    await wait_contained(tb, port)
    return_posted(tb, 1)
    if not await wait_for(tb, drained, 4000, "the device read taken after link down"):
        raise AssertionError("the device read was never taken")
    taken = [(cycle, up) for cycle, _, up, _ in log.sops if cycle >= fall]
    tb.log.info(f"link down at {fall}, device read {read_tlp.detail} taken at {taken}")
    if not taken or taken[-1][1]:
        raise AssertionError(f"the device read was not taken with the link down: {taken}")
    await ClockCycles(dut.clk, 200)

    # Interface specification, Credit exchange: a TLP whose sop beat is taken while the link is
    # down belongs to the old link, and fc_release_o reports none of its credits
    if log.headers(fall):
        tb.model.error(f"non-posted releases {[r for r in log.releases if r[0] >= fall]} "
                       f"reported after link down, with the device read the only non-posted "
                       f"TLP since")

    # Release (interface specification, Release): every TLP of the old link has released its
    # credits, so the release takes effect with the link still down
    await request_release(tb, port)
    if not await wait_released(tb, port, limit=4000):
        raise AssertionError("port 0 was not released with every TLP of the old link gone")

    # A read of the new link returns its one header credit
    rise = tb.cycle
    await Credits(tb, port).room(FC_NONPOSTED, 24)
    injector(tb, port).memory_read(0x3000, 64, requester_id=requester(tb, port), tag=6)
    await wait_for(tb, lambda: 6 in catcher.by_tag, 4000, "the completion of the new link's read")
    await wait_for(tb, lambda: log.headers(rise) >= 1, 4000,
                   "the header credit of the new link's read")
    if log.headers(rise) != 1:
        tb.model.error(f"{log.headers(rise)} non-posted header credits reported for one read "
                       f"of the new link")
    return_posted(tb, 1)
    await finish(tb, error_block=False)


# Malformed one-beat TLPs sent back to back behind a peer read
DROP_RUN = 96


class RequestWatch:
    """Cycle of every non-posted request that leaves one port."""

    def __init__(self, tb, port):
        self.port = port
        self.requests = []
        tb.links[port].listeners.append(self)

    def on_tx_tlp(self, port, tlp, cycle):
        if port == self.port and tlp.is_nonposted():
            self.requests.append((cycle, tlp))


def _malformed(tb, source, cls, index):
    """A one-beat request that the parser drops: Length 1 with a Last BE."""
    address = 0x32000 + 0x40 * index
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ if cls == FC_NONPOSTED else TlpType.MEM_WRITE
    tlp.requester_id = PcieId.from_int(requester(tb, source))
    tlp.tag = 0x40 + index % 32
    tlp.address = address
    if cls == FC_POSTED:
        tlp.data = bytearray(b"\x5a\xa5\x3c\xc3")
    tlp.length = 1
    tlp.first_be = 0xF
    tlp.last_be = 0x1
    return injector(tb, source)._send_tlp("malformed", tlp, f"Length 1 with Last BE, {index}")


def _shown_by(releases, since, cycle):
    return sum(hdr for at, hdr, _ in releases if since <= at <= cycle)


async def _peer_read_behind_drops(tb, credits, cls, tag):
    """A peer read from port 0 to port 1 followed at once by DROP_RUN dropped TLPs of class
    cls. Returns nothing; mismatches go to the model's error list."""
    source, target = 0, 1
    name = "non-posted" if cls == FC_NONPOSTED else "posted"
    nonposted = ReceiveWatch(tb, source, release="nonposted")
    posted = ReceiveWatch(tb, source, release="posted")
    leaving = RequestWatch(tb, target)
    await ClockCycles(tb.dut.clk, 50)
    start = tb.cycle
    await read(tb, credits, source, peer_address(target, 0x9000 + 0x100 * tag), 64, tag)
    for index in range(DROP_RUN):
        _malformed(tb, source, cls, index)
    await wait_for(tb, lambda: links_drained(tb), 4000, "the peer read and the dropped TLPs")
    await wait_for(tb, lambda: leaving.requests, 4000, f"peer read {tag} leaving port {target}")
    await ClockCycles(tb.dut.clk, 50)

    # Interface, Credit exchange: a TLP dropped at its first beat is released in the cycle
    # after that beat, and fc_release_o shows it one cycle later. Device requests and
    # Peer-to-peer: the peer read's header credit is released when the router takes it,
    # which is before its MRd leaves the target port.
    sops = [cycle for cycle, _, _, _ in nonposted.sops if cycle >= start]
    peer_sop, drops = sops[0], sops[1:]
    left = leaving.requests[0][0]
    watch = nonposted if cls == FC_NONPOSTED else posted
    if len(drops) != DROP_RUN:
        tb.model.error(f"{len(drops)} dropped {name} TLPs seen, {DROP_RUN} sent")
    # With drops of the same class the releases cannot be told apart, so only their count is
    # bound: one release may trail, because fc_release_o shows one TLP a cycle.
    lagging = []
    late_peer = None
    for cycle in range(peer_sop, tb.cycle):
        due_drops = sum(1 for sop in drops if sop + 2 <= cycle)
        shown = _shown_by(watch.releases, start, cycle)
        peer_due = int(cycle >= left + 1)
        if cls == FC_NONPOSTED:
            if due_drops + peer_due - shown > 1:
                lagging.append(cycle)
            continue
        if due_drops - shown > 1:
            lagging.append(cycle)
        if peer_due and late_peer is None and _shown_by(nonposted.releases, start, cycle) < 1:
            late_peer = cycle
    final = _shown_by(nonposted.releases, start, tb.cycle)
    tb.log.info(f"{name} run: peer read taken at {peer_sop}, left port {target} at {left}, "
                f"{len(drops)} drops from {drops[0] if drops else None} to "
                f"{drops[-1] if drops else None}, non-posted releases shown at "
                f"{[at for at, _, _ in nonposted.releases if at >= start][:6]}...")
    if late_peer is not None:
        peer_shown = sorted(at for at, _, _ in nonposted.releases if at >= start)
        shown_at = peer_shown[-1] if peer_shown else None
        tb.model.error(f"{name} run: the peer read's non-posted credit was not on fc_release_o "
                       f"by cycle {late_peer}, one after its MRd left port {target}; the last "
                       f"non-posted release of the run showed at {shown_at}, "
                       f"{None if shown_at is None else shown_at - left} cycles after the MRd")
    if lagging:
        tb.model.error(f"{name} run: releases of dropped TLPs more than one behind the cycle "
                       f"after their beat in {len(lagging)} cycles, first {lagging[0]}")
    expected = 1 + (DROP_RUN if cls == FC_NONPOSTED else 0)
    if final != expected:
        tb.model.error(f"{name} run: {final} non-posted header credits released, {expected} "
                       f"expected")
    for watcher in (nonposted, posted):
        tb.clock.samplers.remove(watcher.step)
    tb.links[target].listeners.remove(leaving)


@cocotb.test()
async def peer_read_credit_behind_drops(dut):
    """A device below port 0 sends a peer read to port 1 and, right behind it, a run of
    one-beat requests that the parser drops as malformed, first non-posted and then posted.
    The drops release their credits on fc_release_o one at a time, and the peer read's header
    credit must still show there by the time its MRd has left port 1."""
    tb = await peer_testbench(dut)
    tb.devices[1].latency = 100
    credits = Credits(tb, 0)
    await _peer_read_behind_drops(tb, credits, FC_NONPOSTED, 1)
    await _peer_read_behind_drops(tb, credits, FC_POSTED, 2)
    await finish(tb)
