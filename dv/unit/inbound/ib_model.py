"""Reference model of the inbound path, written from the interface specification."""

from cocotbext.pcie.core.tlp import CplStatus, TlpType

from env.tlp_codec import memory_read_tlp, memory_write_tlp

IRQ_MSI, IRQ_INTX, IRQ_ERR_COR, IRQ_ERR_NONFATAL, IRQ_ERR_FATAL = 0, 1, 2, 3, 4
MSG_ERR = {0x30: IRQ_ERR_COR, 0x31: IRQ_ERR_NONFATAL, 0x33: IRQ_ERR_FATAL}


class HostMemory:
    """Shadow of host memory, written as the model says device writes land."""

    def __init__(self, size):
        self.size = size
        self.data = bytearray(size)

    def write(self, address, data, mask=None):
        for offset, byte in enumerate(data):
            if mask is None or mask[offset]:
                self.data[(address + offset) % self.size] = byte

    def read(self, address, length):
        return bytes(self.data[(address + i) % self.size] for i in range(length))


def mem_write(requester_id, address, data, tag=0, ep=False):
    return memory_write_tlp(requester_id, address, data, tag, poisoned=ep)


def mem_read(requester_id, address, length, tag, tc=0, attr=0):
    tlp = memory_read_tlp(requester_id, address, length, tag)
    tlp.tc = tc
    tlp.attr = attr
    return tlp


def write_mask(tlp):
    """Bytes a write enables, from its DW-aligned address on."""
    length = tlp.length or 1024
    mask = []
    for index in range(length):
        if index == 0:
            be = tlp.first_be
        elif index == length - 1:
            be = tlp.last_be
        else:
            be = 0xF
        mask += [(be >> bit) & 1 for bit in range(4)]
    return mask


def message_header(requester_id, routing, code, tag=0):
    """Msg header without data (the Tlp class packs no message header)."""
    dw0 = (0b001 << 29) | ((0b10000 | routing) << 24)
    dw1 = (requester_id << 16) | (tag << 8) | code
    return dw0 | dw1 << 32


def expected_read_cpls(tlp, memory, mps, bad_beats=(), beat_bytes=64, error=CplStatus.CA):
    """Completions for a device read: cut at every MPS-aligned address, CA for the remainder
    from the first completion whose bus beats include one that fails."""
    address = tlp.address
    length = tlp.length or 1024
    first_be = tlp.first_be
    last_be = tlp.last_be if length > 1 else first_be
    if length == 1 and first_be == 0:
        return [dict(status=CplStatus.SC, byte_count=1, lower_address=address & 0x7C, length=1,
                     data=None, start=address, end=address + 4)]
    first = address + ((first_be & -first_be).bit_length() - 1)
    last = address + 4 * (length - 1) + (last_be.bit_length() - 1)
    cpls = []
    position = first
    while position <= last:
        end = min((position // mps + 1) * mps, last + 1)
        dw_start = position & ~3
        dw_end = ((end - 1) | 3) + 1
        shift = beat_bytes.bit_length() - 1
        beats = range(dw_start >> shift, ((dw_end - 1) >> shift) + 1)
        if any(((beat << shift) % memory.size) >> shift in bad_beats for beat in beats):
            cpls.append(dict(status=error, byte_count=last + 1 - position,
                             lower_address=position & 0x7F, length=0, data=None,
                             start=position, end=last + 1))
            break
        cpls.append(dict(status=CplStatus.SC, byte_count=last + 1 - position,
                         lower_address=position & 0x7F, length=(dw_end - dw_start) // 4,
                         data=memory.read(dw_start, dw_end - dw_start), start=position,
                         end=end))
        position = end
    return cpls


def check_cpl(got, want, request, completer_id, rcb, mps):
    """Compare one completion with the model and with the PCIe completer rules."""
    tlp, payload, _ = got
    name = f"completion for tag {request.tag:#x} at {want['start']:#x}"
    assert tlp.fmt_type in (TlpType.CPL, TlpType.CPL_DATA), name
    assert tlp.status == want["status"], f"{name}: status {tlp.status}"
    assert int(tlp.requester_id) == int(request.requester_id), f"{name}: requester ID"
    assert int(tlp.completer_id) == completer_id, f"{name}: completer ID"
    assert tlp.tag == request.tag, f"{name}: tag"
    assert tlp.tc == request.tc, f"{name}: TC"
    assert int(tlp.attr) == int(request.attr), f"{name}: attributes"
    assert tlp.byte_count == want["byte_count"], \
        f"{name}: byte count {tlp.byte_count} expected {want['byte_count']}"
    assert tlp.lower_address == want["lower_address"], \
        f"{name}: lower address {tlp.lower_address:#x} expected {want['lower_address']:#x}"
    assert not tlp.ep, f"{name}: poisoned"
    if want["status"] != CplStatus.SC:
        assert tlp.fmt_type == TlpType.CPL, f"{name}: error completion with data"
        return
    assert tlp.fmt_type == TlpType.CPL_DATA
    assert (tlp.length or 1024) == want["length"], f"{name}: length {tlp.length}"
    assert len(payload) == 4 * want["length"], f"{name}: payload {len(payload)} bytes"
    assert 4 * want["length"] <= mps, f"{name}: larger than MPS"
    if want["byte_count"] > want["end"] - want["start"]:
        assert want["end"] % rcb == 0, f"{name}: ends off an RCB boundary"
    if want["data"] is not None:
        offset = want["start"] & 3
        stop = want["end"] - (want["start"] & ~3)
        choices = [want["data"]] + want.get("alternatives", [])
        for index in range(offset, stop):
            if all(payload[index] != choice[index] for choice in choices):
                raise AssertionError(
                    f"{name}: data differs at byte {index} of {len(payload)} (length "
                    f"{want['length']}, request {request.address:#x} {request.length} DW): got "
                    f"{payload[index:index+8].hex()} expected one of "
                    f"{[choice[index:index+8].hex() for choice in choices]}")
