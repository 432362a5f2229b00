"""Conversion between the TLP stream beats and cocotbext-pcie Tlp objects."""

import struct

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

HEADER_BITS = 128
MASK32 = 0xFFFFFFFF

READ_TYPES = {TlpType.MEM_READ, TlpType.MEM_READ_64}
CONFIG_READ_TYPES = {TlpType.CFG_READ_0, TlpType.CFG_READ_1}
COMPLETION_TYPES = {TlpType.CPL, TlpType.CPL_DATA, TlpType.CPL_LOCKED, TlpType.CPL_LOCKED_DATA}


class Malformed:
    """Marks a raw beat sequence that no Tlp object can describe."""

    def __init__(self, reason):
        self.reason = reason


class Beat:
    __slots__ = ("hdr", "data", "sop", "eop", "dw_count", "tlp")

    def __init__(self, hdr=0, data=0, sop=False, eop=False, dw_count=0):
        self.tlp = None
        self.hdr = hdr
        self.data = data
        self.sop = sop
        self.eop = eop
        self.dw_count = dw_count


def new_tlp(fmt_type, requester_id, tag=0):
    """A TLP of one type with its Requester ID and tag set."""
    tlp = Tlp()
    tlp.fmt_type = fmt_type
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = tag
    return tlp


def memory_write_tlp(requester_id, address, data, tag=0, poisoned=False):
    """An MWr of data at address, with a 4 DW header above 4 GB."""
    kind = TlpType.MEM_WRITE_64 if address >> 32 else TlpType.MEM_WRITE
    tlp = new_tlp(kind, requester_id, tag)
    tlp.set_addr_be_data(address, data)
    tlp.ep = poisoned
    return tlp


def memory_read_tlp(requester_id, address, length, tag=0):
    """An MRd of length bytes at address. Length 0 gives one DW with no byte enabled."""
    kind = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
    tlp = new_tlp(kind, requester_id, tag)
    tlp.set_addr_be(address, length)
    return tlp


def header_bytes(hdr):
    return b"".join(struct.pack(">L", (hdr >> (32 * index)) & MASK32) for index in range(4))


def header_int(raw):
    raw = bytes(raw[:16]).ljust(16, b"\0")
    value = 0
    for index in range(4):
        (dw,) = struct.unpack_from(">L", raw, 4 * index)
        value |= dw << (32 * index)
    return value


def tlp_to_beats(tlp, data_bits):
    """Cut a Tlp into stream beats: header on the sop beat, payload from DW lane 0."""
    lanes = data_bits // 32
    hdr = header_int(tlp.pack_header())
    payload = bytes(tlp.data) if tlp.has_data() else b""
    dws = [int.from_bytes(payload[4 * k:4 * k + 4], "little") for k in range(len(payload) // 4)]
    if not dws:
        beat = Beat(hdr, 0, True, True, 0)
        beat.tlp = tlp
        return [beat]
    beats = []
    for start in range(0, len(dws), lanes):
        chunk = dws[start:start + lanes]
        data = 0
        for lane, dw in enumerate(chunk):
            data |= dw << (32 * lane)
        beats.append(Beat(hdr if start == 0 else 0, data, start == 0, False, len(chunk)))
    beats[-1].eop = True
    beats[-1].tlp = tlp
    return beats


def beats_to_tlp(beats):
    """Rebuild a Tlp from received beats; raises ValueError on a framing fault."""
    if not beats or not beats[0].sop or not beats[-1].eop:
        raise ValueError("TLP framing: missing sop or eop")
    for beat in beats[1:]:
        if beat.sop:
            raise ValueError("TLP framing: sop inside a packet")
    tlp = Tlp.unpack_header(header_bytes(beats[0].hdr))
    payload = bytearray()
    for beat in beats:
        for lane in range(beat.dw_count):
            payload += ((beat.data >> (32 * lane)) & MASK32).to_bytes(4, "little")
    if tlp.has_data():
        if len(payload) != tlp.length * 4:
            raise ValueError(f"TLP length {tlp.length} DW but {len(payload) // 4} DW on the stream")
    elif payload or len(beats) != 1:
        raise ValueError("header-only TLP with payload beats")
    tlp.data = payload
    return tlp


def fmt_type_name(tlp):
    try:
        return tlp.fmt_type.name
    except ValueError:
        return f"fmt{tlp.fmt}/type{tlp.type:#x}"
