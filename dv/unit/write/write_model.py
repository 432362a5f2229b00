"""Host write model: AXI write bursts to the MWr TLPs, B responses and posted numbers."""

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2
REQ_MEM, REQ_CFG0, REQ_CFG1 = 0, 1, 2
RESP_OKAY, RESP_SLVERR = 0, 2

# Byte enables that reach the top byte of a DW, or start at its bottom byte, with no hole
TOP_BE = {0b1000, 0b1100, 0b1110, 0b1111}
BOTTOM_BE = {0b0001, 0b0011, 0b0111, 0b1111}


def beat_addresses(addr, length, size, burst):
    """AXI4 beat addresses; the first beat keeps an unaligned start."""
    nbytes = 1 << size
    total = (length + 1) * nbytes
    aligned = addr & ~(nbytes - 1)
    out = []
    for index in range(length + 1):
        if burst == BURST_FIXED or index == 0:
            out.append(addr)
        elif burst == BURST_INCR:
            out.append(aligned + index * nbytes)
        else:
            base = addr & ~(total - 1)
            out.append(base + (addr - base + index * nbytes) % total)
    return out


def beat_range(address, size):
    """Bytes a beat carries: from its address to the end of its size-aligned slot."""
    nbytes = 1 << size
    return address, (address & ~(nbytes - 1)) + nbytes


def byte_map(beat_list, addresses, size, bus_bytes):
    """Address to (enabled, value) over the given beats."""
    out = {}
    for (data, strb), address in zip(beat_list, addresses):
        start, stop = beat_range(address, size)
        for byte in range(start, stop):
            lane = byte % bus_bytes
            out[byte] = ((strb >> lane) & 1, (data >> (8 * lane)) & 0xFF)
    return out


def write_runs(request, beats, bus_bytes):
    """Address ranges that TLPs may span, each with its bytes, in the order they are sent.

    INCR is one range. WRAP is the range from the start to the top of the wrap, then the range
    from its bottom to the start. Each FIXED beat is a range of its own.
    """
    addr, length, size, burst = request["addr"], request["len"], request["size"], request["burst"]
    addresses = beat_addresses(addr, length, size, burst)
    if burst == BURST_FIXED:
        runs = []
        for beat, address in zip(beats, addresses):
            start, stop = beat_range(address, size)
            runs.append((start, stop, byte_map([beat], [address], size, bus_bytes)))
        return runs
    bytes_of = byte_map(beats, addresses, size, bus_bytes)
    if burst == BURST_INCR:
        return [(addr, beat_range(addresses[-1], size)[1], bytes_of)]
    total = (length + 1) << size
    base = addr & ~(total - 1)
    if addr == base:
        return [(base, base + total, bytes_of)]
    return [(addr, base + total, bytes_of), (base, addr, bytes_of)]


def segment_dws(start, stop, bytes_of):
    """(DW address, byte enables, 4 data bytes) over [start, stop); disabled bytes are zero."""
    dws = []
    for dw in range(start & ~3, stop, 4):
        be = 0
        data = bytearray(4)
        for offset in range(4):
            byte = dw + offset
            if start <= byte < stop and bytes_of[byte][0]:
                be |= 1 << offset
                data[offset] = bytes_of[byte][1]
        dws.append((dw, be, bytes(data)))
    return dws


def cut_dws(dws):
    """Group DWs into TLPs from the lowest address up, each as long as the rules allow.

    A TLP starting at a DW runs on while the enables of each DW reach its top byte with no hole
    and those of the next DW start at its bottom byte with no hole. If that gives one DW, a DW at
    an address that is a multiple of 8 takes the next DW as well when it has any enable.
    """
    groups = []
    index = 0
    while index < len(dws):
        if dws[index][1] == 0:
            index += 1
            continue
        stop = index
        while (stop + 1 < len(dws) and dws[stop][1] in TOP_BE
               and dws[stop + 1][1] in BOTTOM_BE):
            stop += 1
        if (stop == index and dws[index][0] % 8 == 0 and index + 1 < len(dws)
                and dws[index + 1][1] != 0):
            stop = index + 1
        groups.append(dws[index:stop + 1])
        index = stop + 1
    return groups


def expected_tlps(request, beats, bus_bytes, mps, requester_id):
    """Expected Tlp objects of one memory write burst, in the order they leave."""
    tlps = []
    for start, stop, bytes_of in write_runs(request, beats, bus_bytes):
        cut = start
        while cut < stop:
            boundary = min(stop, (cut // mps + 1) * mps)
            for group in cut_dws(segment_dws(cut, boundary, bytes_of)):
                tlp = Tlp()
                address = group[0][0]
                tlp.fmt_type = TlpType.MEM_WRITE if address < (1 << 32) else TlpType.MEM_WRITE_64
                tlp.address = address
                tlp.length = len(group)
                tlp.first_be = group[0][1]
                tlp.last_be = group[-1][1] if len(group) > 1 else 0
                tlp.requester_id = PcieId.from_int(requester_id)
                tlp.tag = 0
                tlp.data = bytearray(b"".join(dw[2] for dw in group))
                tlps.append(tlp)
            cut = boundary
    return tlps


def cfg_record(request, beat, bus_bytes):
    """The cfg_wr record of an ECAM write: the DW holding the address, its strobes as First BE."""
    data, strb = beat
    addr, size = request["addr"], request["size"]
    start, stop = beat_range(addr, size)
    lane = (addr % bus_bytes) // 4
    be = 0
    for byte in range(start, stop):
        if (strb >> (byte % bus_bytes)) & 1:
            be |= 1 << (byte % 4)
    return dict(id=request["id"], addr=addr, kind=request["kind"], first_be=be,
                data=(data >> (32 * lane)) & 0xFFFFFFFF)
