"""Reference model of the reassembly engine, written from the specification
(sections Completion checks, What the host sees and Timeouts).

It knows pieces, the completions a device sends for them, the completion
checks in their order, and the R beats each piece must return.
"""

from dataclasses import dataclass, field

CELL = 64
PAGE = 4096

# Tag states as the tracker encodes them
FREE, WAITING, COMPLETE, FAILED, STREAMING, QUARANTINED, RETRY = range(7)

# Completion status
SC, UR, CRS, CA = 0, 1, 2, 4

# Request kinds
MEM, CFG0, CFG1 = 0, 1, 2

# Event kinds
EXPIRE, FLUSH, CRS_RETRY = 0, 1, 2

# R data of a configuration read that shows CRS to software: Vendor ID 0x0001, the rest all ones
CRS_VENDOR_DW = 0xFFFF0001

OKAY, SLVERR = 0, 2

EVENT_BITS = ["timeout", "unexpected", "malformed", "byte_count", "lower_addr", "rcb",
              "payload", "poisoned", "ur", "ca", "crs", "rx_overflow", "decode_error"]


def align(value, unit):
    return value - value % unit


@dataclass
class Completion:
    """One completion TLP for a piece, with its payload DWs."""
    tag: int
    status: int = SC
    with_data: bool = True
    tc: int = 0
    ep: bool = False
    length: int = 1
    byte_count: int = 0
    lower_addr: int = 0
    dws: list = field(default_factory=list)
    first_byte: int = 0
    end_byte: int = 0
    piece: object = None
    final_of_piece: bool = False
    # The parser found its payload length wrong and flags its eop beat
    malformed: bool = False
    ro: bool = False


@dataclass
class Piece:
    id: int
    kind: int
    addr: int
    size: int
    beats: int
    last: bool = True
    flush: bool = False
    tc: int = 0
    tag: int = -1
    cfg_value: int = 0
    write: bool = False
    # Device behaviour: CRS answers before the request is accepted
    crs_left: int = 0
    completions: list = field(default_factory=list)
    # Model outcome
    issued: bool = False
    done: bool = False
    fail: str = None
    quarantine: bool = False
    poisoned: list = field(default_factory=list)
    remaining: int = 0
    expected_la: int = 0
    final_eop_cycle: int = None
    final_offer_cycle: int = None
    stamp: int = None
    issue_cycle: int = None
    answered: bool = False
    offer_cycle: int = None
    retries: int = 0
    in_retry: bool = False
    crs_visible: bool = False

    @property
    def vendor_id(self):
        """A configuration read whose bytes include both Vendor ID bytes of register 0."""
        return (self.kind != MEM and not self.write and self.addr & 0xFFF == 0
                and self.size >= 1)

    @property
    def needs_barrier(self):
        """Answers that return data or OKAY wait for the inbound posted barrier."""
        is_cfg = self.kind != MEM
        return self.fail is None or (is_cfg and self.fail in ("ur", "crs"))

    def beat_addrs(self):
        cached = self.__dict__.get("_addrs")
        if cached is not None and cached[0] == (self.addr, self.size, self.beats):
            return cached[1]
        addrs = []
        a = self.addr
        for _ in range(self.beats):
            addrs.append(a)
            a = align(a, 1 << self.size) + (1 << self.size)
        self.__dict__["_addrs"] = ((self.addr, self.size, self.beats), addrs)
        return addrs

    def beat_bytes(self, k):
        a = self.beat_addrs()[k]
        return range(a, align(a, 1 << self.size) + (1 << self.size))

    @property
    def byte_count(self):
        if self.kind != MEM:
            return 4
        if self.flush:
            return 1
        end = align(self.beat_addrs()[-1], 1 << self.size) + (1 << self.size)
        return end - self.addr

    @property
    def lower_addr(self):
        if self.kind != MEM:
            return 0
        if self.flush:
            return self.addr & 0x7C
        return self.addr & 0x7F

    @property
    def cells(self):
        if self.write:
            return 0
        if self.kind != MEM or self.flush:
            return 1
        first = self.addr
        last = self.addr + self.byte_count - 1
        return last // CELL - first // CELL + 1


def make_mem_piece(rng, ident, data_bytes, min_bytes=64, max_bytes=4096, size=None):
    """INCR piece of min..max bytes that stays inside one 4 KB page."""
    max_size = 6 if data_bytes == 64 else 5
    if size is None:
        size = rng.choice([max_size] * 4 + [max_size - 1, 4, 2])
    step = 1 << size
    length = rng.randint(min_bytes, max_bytes)
    base = rng.randrange(0, 1 << 20, PAGE)
    start = rng.randrange(0, PAGE - length + 1) if length < PAGE else 0
    if rng.random() < 0.3:
        start = align(start, step)
    beats = 1
    a = start
    while beats < 256:
        nxt = align(a, step) + step
        if nxt + step > PAGE or nxt + step - start > length:
            break
        a = nxt
        beats += 1
    return Piece(id=ident, kind=MEM, addr=base + start, size=size, beats=beats)


def make_cfg_piece(rng, ident):
    size = rng.choice([0, 1, 2])
    offset = rng.randrange(0, 64, 1 << size)
    base = rng.randrange(0, 1 << 20, PAGE)
    return Piece(id=ident, kind=rng.choice([CFG0, CFG1]), addr=base + offset, size=size, beats=1,
                 cfg_value=rng.getrandbits(32))


def make_cfg_write_piece(rng, ident):
    base = rng.randrange(0, 1 << 20, PAGE)
    return Piece(id=ident, kind=rng.choice([CFG0, CFG1]), addr=base + rng.randrange(0, 64, 4),
                 size=2, beats=1, write=True)


def make_flush_piece(rng, ident):
    base = rng.randrange(0, 1 << 20, PAGE)
    return Piece(id=ident, kind=MEM, addr=base + rng.randrange(0, PAGE, 4), size=2, beats=1,
                 flush=True)


def dws_of(memory, first_dw_addr, length):
    return [int.from_bytes(memory[first_dw_addr + 4 * i:first_dw_addr + 4 * i + 4], "little")
            for i in range(length)]


def split_completions(rng, piece, memory, rcb, mps=512):
    """Completions a device returns for the piece, split at RCB boundaries."""
    if piece.kind != MEM and piece.crs_left > 0:
        piece.crs_left -= 1
        return [Completion(tag=piece.tag, status=CRS, with_data=False, length=0, byte_count=4,
                           lower_addr=0, piece=piece, final_of_piece=True)]
    if piece.write:
        return [Completion(tag=piece.tag, with_data=False, length=0, byte_count=4, lower_addr=0,
                           piece=piece, final_of_piece=True)]
    if piece.kind != MEM:
        cpl = Completion(tag=piece.tag, length=1, byte_count=4, lower_addr=0,
                         dws=[piece.cfg_value], first_byte=0, end_byte=4, piece=piece,
                         final_of_piece=True)
        return [cpl]
    if piece.flush:
        dw = piece.addr & ~3
        cpl = Completion(tag=piece.tag, length=1, byte_count=1, lower_addr=dw & 0x7F,
                         dws=dws_of(memory, dw, 1), first_byte=dw, end_byte=dw + 1, piece=piece,
                         final_of_piece=True)
        return [cpl]
    end = piece.addr + piece.byte_count
    start = piece.addr
    cpls = []
    while start < end:
        units = rng.randint(1, mps // rcb)
        stop = min(end, align(start, rcb) + units * rcb)
        first_dw = align(start, 4)
        length = (stop + 3) // 4 - first_dw // 4
        cpls.append(Completion(tag=piece.tag, length=length, byte_count=end - start,
                               lower_addr=start & 0x7F, dws=dws_of(memory, first_dw, length),
                               first_byte=start, end_byte=stop, piece=piece,
                               final_of_piece=stop == end))
        start = stop
    return cpls


class CheckModel:
    """Completion checks and tag outcomes, applied in the engine's slot order."""

    def __init__(self, rcb, crs_visible=False, crs_limit=0):
        self.rcb = rcb
        self.crs_visible = crs_visible
        self.crs_limit = crs_limit
        self.by_tag = {}
        self.events = {name: 0 for name in EVENT_BITS}
        self.flagged_failures = 0

    def issue(self, piece):
        piece.issued = True
        piece.remaining = piece.byte_count
        piece.expected_la = piece.lower_addr
        self.by_tag[piece.tag] = piece

    def waiting(self, tag, slot_cycle=None):
        """A slot matches a piece issued before the slot entered the engine."""
        piece = self.by_tag.get(tag)
        if piece is None or piece.done or piece.in_retry:
            return False
        return slot_cycle is None or piece.issue_cycle is None or piece.issue_cycle < slot_cycle

    def finish(self, piece, fail=None, quarantine=False):
        piece.done = True
        piece.fail = fail
        piece.quarantine = quarantine

    def event(self, kind, tag, slot_cycle=None):
        piece = self.by_tag.get(tag)
        if piece is not None and piece.in_retry and not piece.done:
            # A configuration request waiting out its CRS delay
            if kind == CRS_RETRY:
                piece.in_retry = False
                return
            piece.in_retry = False
        elif kind == CRS_RETRY or not self.waiting(tag, slot_cycle):
            return
        if kind == EXPIRE:
            self.events["timeout"] += 1
            self.finish(piece, "timeout", True)
        elif kind == FLUSH:
            # A flushed request may still be answered over a link kept up, so the engine
            # retires its tag to quarantine and the tracker frees it where the request is void
            self.finish(piece, "flush", True)

    def completion(self, cpl, tag_in_range=True, slot_cycle=None, posted=0):
        """Returns True when the completion ends its piece well."""
        if not tag_in_range or not self.waiting(cpl.tag, slot_cycle):
            self.events["unexpected"] += 1
            return False
        piece = self.by_tag[cpl.tag]
        if cpl.tc != piece.tc:
            self.events["unexpected"] += 1
            return False
        # Every completion without RO moves the piece's inbound posted barrier
        if not cpl.ro:
            piece.stamp = posted
        is_cfg = piece.kind in (CFG0, CFG1)
        if cpl.status == UR:
            self.events["ur"] += 1
            self.finish(piece, "ur")
            return False
        if cpl.status == CA:
            self.events["ca"] += 1
            self.finish(piece, "ca")
            return False
        if cpl.status == CRS and is_cfg:
            self.events["crs"] += 1
            if self.crs_visible and piece.vendor_id:
                piece.crs_visible = True
                self.finish(piece)
                return True
            if piece.retries < self.crs_limit:
                piece.retries += 1
                piece.in_retry = True
                return False
            self.finish(piece, "crs")
            return False
        if cpl.status != SC:
            self.events["malformed"] += 1
            self.finish(piece, "check", True)
            return False
        if cpl.byte_count != piece.remaining:
            self.events["byte_count"] += 1
            self.finish(piece, "check", True)
            return False
        if cpl.lower_addr != piece.expected_la:
            self.events["lower_addr"] += 1
            self.finish(piece, "check", True)
            return False
        if piece.write:
            # The completion of a configuration write carries no data
            if cpl.with_data:
                self.events["payload"] += 1
                self.finish(piece, "check", True)
                return False
            if cpl.malformed:
                self.flagged_failures += 1
                self.finish(piece, "check", True)
                return False
            self.finish(piece)
            return True
        span = (cpl.length or 1024) * 4
        avail = span - (cpl.lower_addr & 3)
        final = avail >= cpl.byte_count
        if not cpl.with_data or (final and span >= cpl.byte_count + (cpl.lower_addr & 3) + 4):
            self.events["payload"] += 1
            self.finish(piece, "check", True)
            return False
        end = (align(cpl.lower_addr, 4) + span) & 0x7F
        if not final and end % self.rcb != 0:
            self.events["rcb"] += 1
            self.finish(piece, "check", True)
            return False
        if cpl.ep:
            self.events["poisoned"] += 1
            piece.poisoned.append((cpl.first_byte, cpl.end_byte))
        if cpl.malformed:
            # Flagged at its last beat, after the header checks above have counted. The
            # parser counts the flag, and the piece fails like a payload error.
            self.flagged_failures += 1
            self.finish(piece, "check", True)
            return False
        if final:
            self.finish(piece)
            return True
        piece.remaining -= avail
        piece.expected_la = (cpl.lower_addr + avail) & 0x7F
        return False


def expected_beats(piece, memory, data_bytes, error_all_ones, contained):
    """R beats of a finished piece: (resp, {byte lane: value} or None, last, tag_end)."""
    error_resp = OKAY if error_all_ones else SLVERR
    beats = []
    is_cfg = piece.kind in (CFG0, CFG1)
    for k in range(piece.beats):
        lanes = {}
        byte_range = piece.beat_bytes(k)
        last = piece.last and k == piece.beats - 1
        tag_end = k == piece.beats - 1
        if contained or (piece.fail is not None and not (piece.fail in ("ur", "crs") and is_cfg)):
            resp = error_resp
            value = 0xFF if error_all_ones else None
        elif piece.fail in ("ur", "crs"):
            resp, value = OKAY, 0xFF
        elif piece.crs_visible:
            resp, value = OKAY, "crs"
        elif any(lo <= b < hi for lo, hi in piece.poisoned for b in byte_range):
            resp = error_resp
            value = 0xFF if error_all_ones else None
        else:
            resp, value = OKAY, "data"
        for b in byte_range:
            if value is None:
                continue
            if value == "crs":
                lanes[b % data_bytes] = (CRS_VENDOR_DW >> (8 * (b % 4))) & 0xFF
            elif value == "data":
                if piece.flush:
                    lanes[b % data_bytes] = 0
                elif is_cfg:
                    lanes[b % data_bytes] = (piece.cfg_value >> (8 * (b % 4))) & 0xFF
                else:
                    lanes[b % data_bytes] = memory[b]
            else:
                lanes[b % data_bytes] = value
        beats.append((resp, lanes, last, tag_end))
    return beats


def expected_write_resp(piece, error_all_ones, contained):
    """B response of a configuration write from how its tag ended."""
    if contained:
        return SLVERR
    if piece.fail is None:
        return OKAY
    if piece.fail in ("ur", "ca", "crs"):
        return OKAY if error_all_ones else SLVERR
    return SLVERR
