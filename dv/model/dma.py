"""DMA master rules: read slot IDs, writes waiting for B and the ordered-write mode."""

from collections import defaultdict, deque

PORT_BITS = 3
WRITES_WAITING = 512
WRITE_ORDER = 1 << 2
GRANULE_SHIFT = 8
GRANULE_MASK = 0xF
GRANULE_RESET = 4


def granule_bytes(code):
    return 256 << code


class DmaRules:
    """Checks every AR, R, AW and B handshake of the DMA master against the interface
    specification (DMA master and Ordered writes). mode() returns the DMA_CTRL value in force,
    read when an AW is sent."""

    def __init__(self, build, slots, mode, error, beat_bytes):
        self.build = build
        self.slots = slots
        self.slot_bits = (slots - 1).bit_length()
        self.mode = mode
        self.error = error
        self.beat_bytes = beat_bytes
        self.reads = defaultdict(dict)
        self.writes = defaultdict(deque)
        self.granule_code = {}
        self.peak_reads = defaultdict(int)
        self.peak_writes = defaultdict(int)
        self.ordered_checked = 0

    def reset(self):
        """A block reset ends every transaction, answered or not."""
        self.reads.clear()
        self.writes.clear()
        self.granule_code.clear()

    def split(self, identifier):
        return identifier >> self.slot_bits, identifier & ((1 << self.slot_bits) - 1)

    def _burst(self, kind, identifier, address, length, size, burst, cycle):
        beats = length + 1
        if burst != 1 or (1 << size) != self.beat_bytes:
            self.error(f"cycle {cycle}: DMA {kind} {identifier:#x} at {address:#x} is not INCR "
                       f"of the full bus width (burst {burst}, size {size})")
        first = address - address % self.beat_bytes
        last = first + beats * self.beat_bytes - 1
        if first >> 12 != last >> 12:
            self.error(f"cycle {cycle}: DMA {kind} {identifier:#x} at {address:#x}, {beats} "
                       f"beats, crosses 4 KB")
        return address, first + beats * self.beat_bytes - 1

    # Reads: one ID per slot, unique while outstanding, free again at RLAST
    def on_ar(self, identifier, address, length, size, burst, cycle):
        self._burst("read", identifier, address, length, size, burst, cycle)
        port, slot = self.split(identifier)
        if port >= self.build.ports:
            self.error(f"cycle {cycle}: ARID {identifier:#x} names port {port}")
            return
        if slot in self.reads[port]:
            self.error(f"cycle {cycle}: ARID {identifier:#x} sent while slot {slot} of port "
                       f"{port} still waits for RLAST (sent at {self.reads[port][slot]})")
        self.reads[port][slot] = cycle
        self.peak_reads[port] = max(self.peak_reads[port], len(self.reads[port]))
        if len(self.reads[port]) > self.slots:
            self.error(f"cycle {cycle}: port {port} has {len(self.reads[port])} reads "
                       f"outstanding, more than its {self.slots} slots")

    def on_r_last(self, identifier, cycle):
        port, slot = self.split(identifier)
        if self.reads[port].pop(slot, None) is None:
            self.error(f"cycle {cycle}: RLAST for ARID {identifier:#x} with no read of it "
                       f"outstanding")

    # Writes: one ID per port, at most 512 waiting for B, and the ordered-write rule
    def on_aw(self, identifier, address, length, size, burst, cycle):
        first, last = self._burst("write", identifier, address, length, size, burst, cycle)
        port, slot = self.split(identifier)
        if slot:
            self.error(f"cycle {cycle}: AWID {identifier:#x} has slot bits {slot}, zero expected")
        waiting = self.writes[port]
        value = self.mode()
        code = (value >> GRANULE_SHIFT) & GRANULE_MASK
        changed = self.granule_code.get(port, code) != code
        self.granule_code[port] = code
        if value & WRITE_ORDER and waiting:
            self.ordered_checked += 1
            mask = ~(granule_bytes(code) - 1)
            granule = first & mask
            spread = [(low, high) for low, high, _ in waiting
                      if low & mask != granule or high & mask != granule]
            if last & mask != granule or spread or changed:
                self.error(f"cycle {cycle}: port {port} sent the AW of {first:#x} to {last:#x} "
                           f"with WRITE_ORDER set while {len(waiting)} writes wait for B, not "
                           f"all in its {granule_bytes(code)}-byte granule"
                           + (" (GRANULE changed)" if changed else ""))
        waiting.append((first, last, cycle))
        self.peak_writes[port] = max(self.peak_writes[port], len(waiting))
        if len(waiting) > WRITES_WAITING:
            self.error(f"cycle {cycle}: port {port} has {len(waiting)} writes waiting for B, "
                       f"more than {WRITES_WAITING}")

    def on_b(self, identifier, cycle):
        port, _ = self.split(identifier)
        if not self.writes[port]:
            self.error(f"cycle {cycle}: B for AWID {identifier:#x} with no write waiting")
            return
        self.writes[port].popleft()
