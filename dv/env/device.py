"""Device models behind a root port: our own completer with faults, and cocotbext-pcie's endpoint."""

import random
import struct
from collections import deque

import cocotb
from cocotbext.pcie.core.endpoint import MemoryEndpoint
from cocotbext.pcie.core.device import Device
from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from .link import FC_NONPOSTED, FC_POSTED
from .tlp_codec import (Beat, header_int, memory_read_tlp, memory_write_tlp, new_tlp,
                        tlp_to_beats)

MEMORY_READS = {TlpType.MEM_READ, TlpType.MEM_READ_64}
CONFIG_READS = {TlpType.CFG_READ_0, TlpType.CFG_READ_1}
CONFIG_WRITES = {TlpType.CFG_WRITE_0, TlpType.CFG_WRITE_1}
MEMORY_WRITES = {TlpType.MEM_WRITE, TlpType.MEM_WRITE_64}


def memory_byte(port, address, salt=0):
    value = (address * 0x9E3779B1) ^ (address >> 11) ^ (port * 0x5B) ^ salt
    return (value ^ (value >> 8) ^ (value >> 16)) & 0xFF


def memory_bytes(port, start, count, salt=0):
    return bytes(memory_byte(port, start + index, salt) for index in range(count))


def config_dword(bus, device, function, register):
    value = (bus << 24) ^ (device << 19) ^ (function << 16) ^ (register * 0x01010101) ^ 0x5A3C
    return value & 0xFFFFFFFF


class Stream:
    """Completions of one request, sent in address order once ready."""

    __slots__ = ("ready", "tlps", "tag")

    def __init__(self, ready, tlps, tag):
        self.ready = ready
        self.tlps = deque(tlps)
        self.tag = tag


class DeviceModel:
    """Memory and configuration completer with programmable latency, splitting and faults.

    fault_plan(request, serial) returns None or a dict with "kind" and options. Kinds:
    mid_rcb, bc_off, la_off, poison, long, ur, ca, crs, stop, drop, late, stale, cfg_bus0, and
    hold_tail, which changes only the timing below. Any kind can add "tail_delay" to hold
    every completion after the first back by that many cycles from the request, and "latency"
    to send the first one after that many cycles instead of the device's latency.
    """

    def __init__(self, port, link, seed=0, bus=1):
        self.port = port
        self.link = link
        self.random = random.Random(seed * 7919 + port)
        self.latency = 100
        self.jitter = 0
        self.rcb = 64
        self.split = "rcb"
        self.mps = 512
        self.order = "random"
        self.fault_plan = None
        self.bus = bus
        self.salt = 0
        self.streams = []
        self.stale = {}
        self.requests = []
        self.faults_applied = []
        self.return_np_credits = True
        self.return_posted_credits = True
        self.written = {}
        self.posted = []

    # Requests from the root port
    def on_tx_tlp(self, port, tlp, cycle):
        if port != self.port:
            return
        if tlp.is_posted():
            self.on_posted(tlp, cycle)
            return
        if not tlp.is_nonposted():
            return
        serial = len(self.requests)
        self.requests.append((cycle, tlp))
        if self.return_np_credits:
            self.link.return_credits(FC_NONPOSTED, 1, tlp.get_data_credits())
        if tlp.tag in self.stale:
            tlps = self.stale.pop(tlp.tag)
            self.streams.insert(0, Stream(cycle + 1, tlps, tlp.tag))
        fault = self.fault_plan(tlp, serial) if self.fault_plan else None
        tlps = self.complete(tlp, fault)
        self.apply_writes(tlp, tlps)
        delay = self.latency + (self.random.randint(0, self.jitter) if self.jitter else 0)
        if fault and "latency" in fault:
            delay = fault["latency"]
        if fault:
            self.faults_applied.append((serial, tlp.tag, fault["kind"]))
            kind = fault["kind"]
            if kind == "drop":
                return
            if kind == "stop":
                keep = max(0, min(len(tlps) - 1, fault.get("keep", len(tlps) // 2)))
                tlps = tlps[:keep]
            if kind == "late":
                delay = fault["delay"]
            if kind == "stale":
                self.stale[tlp.tag] = tlps
                return
        tail_delay = fault.get("tail_delay") if fault else None
        if tail_delay is not None and len(tlps) > 1:
            self.streams.append(Stream(cycle + tail_delay, tlps[1:], tlp.tag))
            tlps = tlps[:1]
        if tlps:
            self.streams.append(Stream(cycle + delay, tlps, tlp.tag))

    # Posted writes land in memory as they arrive, so a later read returns their bytes
    def on_posted(self, tlp, cycle):
        self.posted.append((cycle, tlp))
        if self.return_posted_credits:
            self.link.return_credits(FC_POSTED, 1, tlp.get_data_credits())
        if tlp.fmt_type not in MEMORY_WRITES:
            return
        base = tlp.address & ~3
        data = bytes(tlp.data)
        for index in range(tlp.length):
            mask = 0xF
            if index == 0:
                mask = tlp.first_be
            elif index == tlp.length - 1:
                mask = tlp.last_be
            for lane in range(4):
                if mask >> lane & 1:
                    self.written[base + 4 * index + lane] = data[4 * index + lane]

    def apply_writes(self, request, tlps):
        if not self.written or request.fmt_type not in MEMORY_READS or request.first_be == 0:
            return
        first = request.address + request.get_first_be_offset()
        total = request.get_be_byte_count()
        for cpl in tlps:
            if not cpl.data or cpl.status != CplStatus.SC:
                continue
            start = (first + total - (cpl.byte_count or 4096)) & ~3
            data = bytearray(cpl.data)
            for index in range(len(data)):
                value = self.written.get(start + index)
                if value is not None:
                    data[index] = value
            cpl.data = data

    def read_byte(self, address):
        value = self.written.get(address)
        return memory_byte(self.port, address, self.salt) if value is None else value

    def next_tlp(self, cycle):
        ready = [stream for stream in self.streams if stream.ready <= cycle]
        if not ready:
            return None
        if self.order == "random":
            stream = self.random.choice(ready)
        else:
            stream = min(ready, key=lambda item: item.ready)
        tlp = stream.tlps.popleft()
        if not stream.tlps:
            self.streams.remove(stream)
        return tlp

    def idle(self):
        return not self.streams

    # Completion building
    def completer_id(self, tlp):
        if tlp.fmt_type in CONFIG_READS or tlp.fmt_type in CONFIG_WRITES:
            return tlp.completer_id
        return PcieId(self.bus, 0, 0)

    def complete(self, tlp, fault):
        kind = fault["kind"] if fault else None
        completer = self.completer_id(tlp)
        if kind == "cfg_bus0":
            completer = PcieId(0, 0, tlp.completer_id.function)
        if kind in ("ur", "ca", "crs"):
            status = {"ur": CplStatus.UR, "ca": CplStatus.CA, "crs": CplStatus.CRS}[kind]
            cpl = Tlp.create_completion_for_tlp(tlp, completer, False, status)
            if tlp.fmt_type in MEMORY_READS:
                first = tlp.address + tlp.get_first_be_offset()
                cpl.byte_count = tlp.get_be_byte_count() & 0xFFF
                cpl.lower_address = first & 0x7F
            else:
                cpl.byte_count = 4
            return [cpl]
        if tlp.fmt_type in CONFIG_READS:
            cpl = Tlp.create_completion_data_for_tlp(tlp, completer)
            dword = config_dword(tlp.completer_id.bus, tlp.completer_id.device,
                                 tlp.completer_id.function, tlp.address)
            cpl.set_data(struct.pack("<L", dword))
            cpl.byte_count = 4
            cpl.lower_address = 0
            return [cpl]
        if tlp.fmt_type in CONFIG_WRITES:
            cpl = Tlp.create_completion_for_tlp(tlp, completer)
            cpl.byte_count = 4
            cpl.lower_address = 0
            return [cpl]
        if tlp.fmt_type not in MEMORY_READS:
            return [Tlp.create_ur_completion_for_tlp(tlp, completer)]

        if tlp.first_be == 0 and tlp.length == 1:
            cpl = Tlp.create_completion_data_for_tlp(tlp, completer)
            cpl.set_data(memory_bytes(self.port, tlp.address, 4, self.salt))
            cpl.byte_count = 1
            cpl.lower_address = tlp.address & 0x7C
            return [cpl]

        first = tlp.address + tlp.get_first_be_offset()
        total = tlp.get_be_byte_count()
        last = first + total - 1
        ranges = self.split_ranges(first, last)
        if kind == "mid_rcb" and len(ranges) > 1:
            start, end = ranges[0]
            cut = max(((start & ~3) + 4), end - 32)
            ranges[0] = (start, cut)
            ranges[1] = (cut, ranges[1][1])
        tlps = []
        for index, (start, end) in enumerate(ranges):
            cpl = Tlp.create_completion_data_for_tlp(tlp, completer)
            dw_start = start & ~3
            dw_end = (min(end, last + 1) + 3) & ~3
            cpl.set_data(memory_bytes(self.port, dw_start, dw_end - dw_start, self.salt))
            cpl.byte_count = (last + 1 - start) & 0xFFF
            cpl.lower_address = start & 0x7F
            tlps.append(cpl)
        if kind == "tc_extra":
            extra = Tlp(tlps[0])
            extra.tc = 1
            tlps.insert(0, extra)
        if kind in ("bc_off", "la_off", "poison", "long"):
            index = fault.get("index", len(tlps) // 2)
            index = min(index, len(tlps) - 1)
            if kind == "long":
                # Byte Count and Lower Address stay right, only Length grows
                tlps[index].set_data(bytes(tlps[index].data) + bytes(4 * fault.get("extra", 1)))
            elif kind == "bc_off":
                tlps[index].byte_count = (tlps[index].byte_count + fault.get("delta", 1)) & 0xFFF
            elif kind == "la_off":
                tlps[index].lower_address = (tlps[index].lower_address
                                             + fault.get("delta", 1)) & 0x7F
            else:
                tlps[index].ep = True
        return tlps

    def split_ranges(self, first, last):
        """Completion byte ranges [start, end) that end on RCB boundaries."""
        ranges = []
        start = first
        rcb = self.rcb
        while start <= last:
            boundary = (start // rcb + 1) * rcb
            if self.split == "whole":
                limit = (start & ~3) + self.mps
                boundary = max(boundary, (limit // rcb) * rcb)
            elif self.split == "random":
                limit = (start & ~3) + self.mps
                highest = max(boundary, (limit // rcb) * rcb)
                steps = (highest - boundary) // rcb
                boundary += rcb * self.random.randint(0, steps)
            end = min(boundary, last + 1)
            ranges.append((start, end))
            start = end
        return ranges


class PcieEndpointDevice:
    """cocotbext-pcie Device with a MemoryEndpoint behind an adapter to our TLP stream.

    The endpoint's own SimPort pair carries the TLPs; completions it returns are queued and
    offered to the root port after the programmed latency.
    """

    def __init__(self, port, link, bar_base, bar_size=1 << 20, latency=50):
        self.port = port
        self.link = link
        self.latency = latency
        self.endpoint = MemoryEndpoint()
        self.endpoint.vendor_id = 0x1234
        self.endpoint.device_id = 0x5678
        self.memory = self.endpoint.add_mem_region(bar_size)
        self.endpoint.bar[0] = bar_base & 0xFFFFFFF0
        self.endpoint.memory_space_enable = True
        self.device = Device(self.endpoint)
        self.host_side = SimPort(fc_init=[[0] * 6] * 8)
        self.host_side.rx_handler = self._receive
        self.host_side.connect(self.device.upstream_port)
        self.queue = deque()
        self.clock = None
        self.requests = []

    def fill(self, pattern):
        self.memory[:] = pattern(len(self.memory))

    def on_tx_tlp(self, port, tlp, cycle):
        if port != self.port:
            return
        self.requests.append((cycle, tlp))
        if tlp.is_nonposted():
            self.link.return_credits(FC_NONPOSTED, 1, tlp.get_data_credits())
        elif tlp.is_posted():
            self.link.return_credits(FC_POSTED, 1, tlp.get_data_credits())
        cocotb.start_soon(self.host_side.send(Tlp(tlp)))

    async def _receive(self, tlp):
        tlp.release_fc()
        # cocotbext-pcie leaves Byte Count 0 on the completion of a configuration write, where
        # PCIe gives 4 for every completion but a memory read's, so the adapter sets it
        if tlp.fmt_type == TlpType.CPL and tlp.status == CplStatus.SC and tlp.byte_count == 0:
            tlp.byte_count = 4
        cycle = self.clock.cycle if self.clock else 0
        self.queue.append((cycle + self.latency, Tlp(tlp)))

    def next_tlp(self, cycle):
        if self.queue and self.queue[0][0] <= cycle:
            return self.queue.popleft()[1]
        return None

    def idle(self):
        return not self.queue


# Error injection from the device side
MSG_TO_RC = 0x10
MSG_LOCAL = 0x14
MSG_ERR_COR = 0x30
MSG_ERR_NONFATAL = 0x31
MSG_ERR_FATAL = 0x33
MSG_ASSERT_INTA = 0x20
MSG_DEASSERT_INTA = 0x24


class InjectedTlp:
    """A TLP sent by the device model on purpose, with the header as it goes on the stream.

    kind is one of "malformed", "request", "poisoned_request", "message", "unexpected" or
    "overflow"; tlp is the cocotbext-pcie Tlp where one can describe it.
    """

    injected = True

    def __init__(self, kind, header, tlp=None, detail=""):
        self.kind = kind
        self.header = header
        self.tlp = tlp
        self.detail = detail

    def __repr__(self):
        return f"InjectedTlp({self.kind}, {self.detail}, hdr {self.header:#034x})"


def _raw_header(*dws):
    value = 0
    for index, dw in enumerate(dws):
        value |= (dw & 0xFFFF_FFFF) << (32 * index)
    return value


class ErrorInjector:
    """Builds the TLPs that make each error kind of a port occur, and queues them on its
    receive stream."""

    def __init__(self, link, requester_id):
        self.link = link
        self.requester_id = requester_id

    def _send_raw(self, injected, payload_dws=()):
        beats = []
        lanes = self.link.data_bits // 32
        if not payload_dws:
            beats.append(Beat(injected.header, 0, True, True, 0))
        for start in range(0, len(payload_dws), lanes):
            chunk = payload_dws[start:start + lanes]
            data = 0
            for lane, dw in enumerate(chunk):
                data |= (dw & 0xFFFF_FFFF) << (32 * lane)
            beats.append(Beat(injected.header if start == 0 else 0, data, start == 0, False,
                              len(chunk)))
        beats[-1].eop = True
        beats[-1].tlp = injected
        self.link.rx_beats.extend(beats)
        return injected

    def _send_tlp(self, kind, tlp, detail):
        injected = InjectedTlp(kind, header_int(tlp.pack_header()), tlp, detail)
        beats = tlp_to_beats(tlp, self.link.data_bits)
        beats[-1].tlp = injected
        self.link.rx_beats.extend(beats)
        return injected

    # MALFORMED_TLP
    def malformed_type(self):
        """A header-only TLP of a reserved type (Fmt 000, Type 00011)."""
        header = _raw_header((0b000 << 29) | (0b00011 << 24) | 1, self.requester_id << 16)
        return self._send_raw(InjectedTlp("malformed", header, detail="reserved type"))

    def malformed_length(self, tag=0x33):
        """A CplD whose Length asks for 8 DWs while its only beat carries 2."""
        header = _raw_header((0b010 << 29) | (0x0A << 24) | 8, 32, (self.requester_id << 16)
                             | (tag << 8))
        return self._send_raw(InjectedTlp("malformed", header, detail="short CplD"),
                              [0x1111_1111, 0x2222_2222])

    def _completion(self, fmt_type, tag, data):
        """A 4-byte completion that no request of the port asked for."""
        tlp = new_tlp(fmt_type, self.requester_id, tag)
        tlp.byte_count = 4
        tlp.set_data(data)
        return tlp

    def locked_completion(self, tag=0x21):
        tlp = self._completion(TlpType.CPL_LOCKED_DATA, tag, b"\x01\x02\x03\x04")
        return self._send_tlp("malformed", tlp, "locked completion")

    # UNEXPECTED_CPL
    def stray_completion(self, tag=0x7E):
        tlp = self._completion(TlpType.CPL_DATA, tag, b"\x11\x22\x33\x44")
        return self._send_tlp("unexpected", tlp, "completion for a free tag")

    # POISONED_REQ and UNSUPPORTED_REQ
    def memory_write(self, address, data, poisoned=False, requester_id=0x0100, tag=0,
                     kind="dma"):
        tlp = memory_write_tlp(requester_id, address, data, tag, poisoned)
        kind = "poisoned_request" if poisoned else kind
        return self._send_tlp(kind, tlp, f"MWr {address:#x} {len(data)} bytes")

    def memory_read(self, address, length, requester_id=0x0100, tag=0, kind="dma"):
        tlp = memory_read_tlp(requester_id, address, length, tag)
        return self._send_tlp(kind, tlp, f"MRd {address:#x} {length} bytes")

    def io_read(self, address=0x100, requester_id=0x0100, tag=1):
        tlp = new_tlp(TlpType.IO_READ, requester_id, tag)
        tlp.set_addr_be(address, 4)
        return self._send_tlp("request", tlp, "IO read")

    # Messages: ERR_COR, ERR_NONFATAL, ERR_FATAL and INTx
    def message(self, code, requester_id=0x0100, routing=MSG_TO_RC, tag=0):
        header = _raw_header((0b001 << 29) | (routing << 24), (requester_id << 16)
                             | (tag << 8) | code)
        injected = InjectedTlp("message", header, detail=f"message {code:#04x}")
        injected.code = code
        injected.requester_id = requester_id
        return self._send_raw(injected)

    def intx(self, pin, assert_level, requester_id=0x0100):
        code = (MSG_ASSERT_INTA if assert_level else MSG_DEASSERT_INTA) + pin
        return self.message(code, requester_id, MSG_LOCAL)
