"""Outbound read engine: cutting an AR into pieces and the request TLP each piece becomes."""

from dataclasses import dataclass, field

from .frontend import BURST_FIXED, BURST_WRAP, beat_addresses

FMT_MRD32 = 0x00
FMT_MRD64 = 0x20
FMT_CFGRD0 = 0x04
FMT_CFGRD1 = 0x05


@dataclass
class Piece:
    ar: object
    port: int
    kind: str  # "mem", "flush", "cfg0" or "cfg1"
    beats: list  # (first byte, last byte) per R beat
    last: bool
    index: int = 0
    target: object = None

    # request header as the specification defines it
    fmt_type: int = 0
    address: int = 0
    length: int = 1
    first_be: int = 0
    last_be: int = 0
    byte_count: int = 0
    lower_addr: int = 0

    # run-time state, filled by the tracker and reassembly model
    tag: int = -1
    tx_cycle: int = -1
    answered_cycle: int = -1
    state: str = "queued"
    remaining: int = 0
    expected_la: int = 0
    next_addr: int = 0
    data: dict = field(default_factory=dict)
    poisoned: set = field(default_factory=set)
    outcome: str = ""
    fail_reason: str = ""
    final_rx_cycle: int = -1
    ambiguous: bool = False
    queue_timeout: bool = False
    beats_sent: int = 0
    first_r_cycle: int = -1
    settings: object = None

    # pairing with request TLPs, kept by the port's request order
    slot: int = -1
    entered: int = -1
    candidate_from: int = None
    must_precede: int = None
    twin: bool = False
    alternatives: list = field(default_factory=list, compare=False, repr=False)

    @property
    def first(self):
        return self.beats[0][0]

    @property
    def end(self):
        return self.beats[-1][1]

    def cells(self):
        return self.end // 64 - self.first // 64 + 1


def _be_range(first, last):
    """Length, first BE and last BE for the byte range first..last."""
    first_dw = first >> 2
    last_dw = last >> 2
    length = last_dw - first_dw + 1
    first_be = (0xF << (first & 3)) & 0xF
    last_be = 0xF >> (3 - (last & 3))
    if length == 1:
        return 1, first_be & last_be, 0
    return length, first_be, last_be


def _memory_header(piece):
    piece.fmt_type = FMT_MRD32 if (piece.first >> 32) == 0 else FMT_MRD64
    piece.length, piece.first_be, piece.last_be = _be_range(piece.first, piece.end)
    piece.address = piece.first & ~3
    piece.byte_count = piece.end - piece.first + 1
    piece.lower_addr = piece.first & 0x7F


def cut(ar, target, settings, serial, build=None):
    """Pieces of one decoded AR, in the order they leave the port."""
    beats = beat_addresses(ar)
    if target.kind in ("cfg0", "cfg1"):
        piece = Piece(ar, target.port, target.kind, beats, True, target=target)
        lo, hi = beats[0]
        piece.fmt_type = FMT_CFGRD0 if target.kind == "cfg0" else FMT_CFGRD1
        piece.length = 1
        piece.first_be = _be_range(lo, hi)[1]
        piece.last_be = 0
        piece.address = target.register & 0xFFC
        piece.byte_count = 4
        piece.lower_addr = 0
        return [piece]
    if ar.flush:
        piece = Piece(ar, target.port, "flush", beats[:1], True, target=target)
        piece.fmt_type = FMT_MRD32 if (ar.addr >> 32) == 0 else FMT_MRD64
        piece.length = 1
        piece.first_be = 0
        piece.last_be = 0
        piece.address = ar.addr & ~3
        piece.byte_count = 1
        piece.lower_addr = ar.addr & 0x7C
        return [piece]

    mrrs = settings.cut_size(build) if build is not None else settings.mrrs
    groups = []
    if ar.burst == BURST_FIXED:
        groups = [[beat] for beat in beats]
    else:
        for beat in beats:
            if groups:
                previous = groups[-1][-1]
                contiguous = beat[0] == previous[1] + 1
                same_block = (beat[0] // mrrs) == (previous[1] // mrrs)
                same_page = (beat[0] >> 12) == (previous[1] >> 12)
                if contiguous and same_block and same_page:
                    groups[-1].append(beat)
                    continue
            groups.append([beat])
    pieces = []
    for index, group in enumerate(groups):
        piece = Piece(ar, target.port, "mem", group, index == len(groups) - 1, index, target)
        _memory_header(piece)
        pieces.append(piece)
    return pieces


def ranges_cover_burst(ar, pieces):
    """Independent check that the pieces' byte ranges tile the burst exactly, in beat order."""
    beats = beat_addresses(ar)
    if ar.flush:
        return len(pieces) == 1
    flat = [beat for piece in pieces for beat in piece.beats]
    if flat != beats:
        return False
    if ar.burst == BURST_FIXED:
        return all(piece.first == ar.addr for piece in pieces)
    for piece in pieces:
        for (lo_a, hi_a), (lo_b, _) in zip(piece.beats, piece.beats[1:]):
            if lo_b != hi_a + 1:
                return False
    if ar.burst != BURST_WRAP:
        total = set()
        for lo, hi in beats:
            total.update(range(lo, hi + 1))
        covered = set()
        for piece in pieces:
            covered.update(range(piece.first, piece.end + 1))
        return covered == total
    return True
