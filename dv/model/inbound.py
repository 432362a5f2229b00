"""Inbound requests: completer-side splitting rules and the reference data of device reads."""

from cocotbext.axi.address_space import MemoryRegion
from cocotbext.pcie.core.rc import RootComplex
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType


def split_problems(request, completions, rcb, mps, memory=None):
    """Check the completions of one device read against the completer rules: each ends on an
    RCB boundary unless it is the last, carries at most MPS, and has the Byte Count and Lower
    Address of the bytes still to come. memory maps a byte address to its value."""
    problems = []
    if not completions:
        return ["no completion"]
    first = request.address + request.get_first_be_offset()
    if request.length == 1 and request.first_be == 0:
        total = 1
    else:
        total = request.get_be_byte_count()
    address = first
    remaining = total
    data = bytearray()
    for index, cpl in enumerate(completions):
        where = f"completion {index} of tag {request.tag}"
        if int(cpl.status) != int(CplStatus.SC):
            problems.append(f"{where}: status {int(cpl.status)}")
            break
        byte_count = cpl.byte_count or 4096
        if byte_count != remaining:
            problems.append(f"{where}: Byte Count {byte_count}, {remaining} still to come")
        if cpl.lower_address != address & 0x7F:
            problems.append(f"{where}: Lower Address {cpl.lower_address:#x}, expected "
                            f"{address & 0x7F:#x}")
        payload = bytes(cpl.data)
        if len(payload) > mps:
            problems.append(f"{where}: {len(payload)} bytes above MPS {mps}")
        end = (address & ~3) + len(payload)
        delivered = min(end, first + total) - address
        last = delivered >= remaining
        if not last and end % rcb:
            problems.append(f"{where}: ends at {end:#x}, not on RCB {rcb}")
        offset = address & 3
        data += payload[offset:offset + delivered]
        address += delivered
        remaining -= delivered
        if remaining <= 0:
            if index != len(completions) - 1:
                problems.append(f"{where}: {len(completions) - index - 1} completions after "
                                f"the last byte")
            break
    if remaining > 0 and not problems:
        problems.append(f"tag {request.tag}: {remaining} bytes never completed")
    if memory is not None and request.first_be:
        expected = bytes(memory(first + index) for index in range(total))
        if bytes(data[:total]) != expected:
            wrong = next(index for index in range(min(len(data), total))
                         if data[index] != expected[index]) if data else 0
            problems.append(f"tag {request.tag}: data differs from memory from byte {wrong}")
    return problems


# The root complex model keeps regions of its own at low addresses, so its copy of host memory
# is placed at this offset, which leaves the low seven address bits alone.
REFERENCE_OFFSET = 1 << 40


class ReferenceCompleter:
    """cocotbext-pcie's root complex as a completer over a copy of host memory."""

    def __init__(self, base, size):
        self.rc = RootComplex()
        self.region = MemoryRegion(size)
        self.base = base
        self.rc.mem_address_space.register_region(self.region, REFERENCE_OFFSET + base)
        self.sent = []

        async def capture(tlp):
            self.sent.append(tlp)

        self.rc.send = capture

    async def load(self, offset, data):
        await self.region.write(offset, data)

    async def complete(self, request, rcb, mps):
        self.rc.read_completion_boundary = rcb == 128
        self.rc._max_payload_size = (mps // 128).bit_length() - 1
        self.sent = []
        moved = Tlp(request)
        moved.fmt_type = TlpType.MEM_READ_64
        moved.address = request.address + REFERENCE_OFFSET
        await self.rc.handle_mem_read_tlp(moved)
        return list(self.sent)
