"""Host slave front end: address decode of an AR and the local responder."""

from dataclasses import dataclass

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2


@dataclass
class ArRecord:
    id: int
    addr: int
    len: int
    size: int
    burst: int
    flush: bool
    cycle: int = 0
    serial: int = 0
    target_key: object = None
    targets: frozenset = frozenset()
    held: bool = False
    hold_open: bool = False
    hold_end: int = -1
    hold_late: int = -1
    hold_rank: int = 0
    behind_release: bool = False


@dataclass
class Target:
    kind: str  # "mem", "cfg0", "cfg1" or "local"
    port: int = -1
    resp: int = RESP_OKAY
    bus: int = 0
    device: int = 0
    function: int = 0
    register: int = 0


def decode(ar, build, block, ports):
    """Decode an AR by its start address, in the order the specification gives."""
    addr = ar.addr
    if block.ecam_enable and (addr >> 28) == (block.ecam_base >> 28):
        bus = (addr >> 20) & 0xFF
        device = (addr >> 15) & 0x1F
        function = (addr >> 12) & 0x7
        register = addr & 0xFFF
        for index in range(build.ports):
            settings = ports[index]
            if settings.secondary_bus == 0:
                continue
            if settings.secondary_bus <= bus <= settings.subordinate_bus:
                single = ar.len == 0 and ar.size <= 2
                if ar.flush or not single:
                    return Target("local", index, RESP_SLVERR)
                kind = "cfg0" if bus == settings.secondary_bus else "cfg1"
                return Target(kind, index, RESP_OKAY, bus, device, function, register)
        return Target("local", -1, RESP_DECERR)
    for index in range(build.ports):
        for window in ports[index].windows:
            if window.holds(addr):
                return Target("mem", index)
    return Target("local", -1, RESP_DECERR)


def beat_addresses(ar):
    """AXI beat start addresses and the last byte of each beat."""
    nbytes = 1 << ar.size
    beats = []
    if ar.burst == BURST_FIXED:
        for _ in range(ar.len + 1):
            beats.append((ar.addr, (ar.addr | (nbytes - 1))))
        return beats
    if ar.burst == BURST_WRAP:
        total = nbytes * (ar.len + 1)
        bottom = ar.addr - (ar.addr % total)
        addr = ar.addr
        for _ in range(ar.len + 1):
            beats.append((addr, addr | (nbytes - 1)))
            addr = (addr & ~(nbytes - 1)) + nbytes
            if addr >= bottom + total:
                addr = bottom
        return beats
    addr = ar.addr
    for _ in range(ar.len + 1):
        beats.append((addr, addr | (nbytes - 1)))
        addr = (addr & ~(nbytes - 1)) + nbytes
    return beats
