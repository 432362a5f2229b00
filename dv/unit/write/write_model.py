"""Host write model: AXI write bursts to the MWr TLPs, B responses and posted numbers."""

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

BURST_FIXED, BURST_INCR, BURST_WRAP = 0, 1, 2
REQ_MEM, REQ_CFG0, REQ_CFG1 = 0, 1, 2
RESP_OKAY, RESP_SLVERR = 0, 2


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


def byte_runs(start, stop, bytes_of):
    """Runs of consecutive enabled bytes in [start, stop), as (first, last) addresses."""
    runs = []
    for byte in range(start, stop):
        if not bytes_of[byte][0]:
            continue
        if runs and runs[-1][1] == byte - 1:
            runs[-1] = (runs[-1][0], byte)
        else:
            runs.append((byte, byte))
    return runs


def group_runs(runs):
    """One MWr per run, except that a run ending inside the QW where it starts takes every
    later run that also ends inside that QW."""
    groups = []
    index = 0
    while index < len(runs):
        first, last = runs[index]
        qw_top = first | 7
        stop = index
        if last <= qw_top:
            while stop + 1 < len(runs) and runs[stop + 1][1] <= qw_top:
                stop += 1
        groups.append(runs[index:stop + 1])
        index = stop + 1
    return groups


def group_tlp(group, bytes_of, requester_id):
    first = group[0][0]
    last = group[-1][1]
    enabled = set()
    for run_first, run_last in group:
        enabled.update(range(run_first, run_last + 1))
    dw_first = first & ~3
    dw_last = last & ~3
    data = bytearray()
    for dw in range(dw_first, dw_last + 4, 4):
        for byte in range(dw, dw + 4):
            data.append(bytes_of[byte][1] if byte in enabled else 0)
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE if dw_first < (1 << 32) else TlpType.MEM_WRITE_64
    tlp.address = dw_first
    tlp.length = (dw_last - dw_first) // 4 + 1
    tlp.first_be = sum(1 << k for k in range(4) if dw_first + k in enabled)
    tlp.last_be = (sum(1 << k for k in range(4) if dw_last + k in enabled)
                   if tlp.length > 1 else 0)
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = 0
    tlp.data = data
    return tlp


def expected_tlps(request, beats, bus_bytes, mps, requester_id):
    """Expected Tlp objects of one memory write burst, in the order they leave."""
    tlps = []
    for start, stop, bytes_of in write_runs(request, beats, bus_bytes):
        cut = start
        while cut < stop:
            boundary = min(stop, (cut // mps + 1) * mps)
            for group in group_runs(byte_runs(cut, boundary, bytes_of)):
                tlps.append(group_tlp(group, bytes_of, requester_id))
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
