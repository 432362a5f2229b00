"""Request TLP order of the model against the front end's read queue, without a simulator."""

from types import SimpleNamespace

import pytest
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from model import BuildConfig, TclModel
from model.frontend import ArRecord

SIZE = 6
INCR = 1


def _model():
    model = TclModel(BuildConfig())
    for port, settings in enumerate(model.ports):
        settings.windows[0].enable = True
        settings.windows[0].base = 0x1_0000_0000 * (port + 1)
        settings.windows[0].limit = settings.windows[0].base + 0xFFFF_FFFF
        settings.requester_id = port << 3
    return model


def _read(model, arid, port, offset, beats, cycle):
    ar = ArRecord(arid, model.ports[port].windows[0].base + offset, beats - 1, SIZE, INCR, False,
                  cycle=cycle)
    _, pieces = model.on_ar(ar)
    return ar, pieces


def _tlp(model, port, fmt_type, tag):
    tlp = Tlp()
    tlp.fmt_type = fmt_type
    tlp.requester_id = PcieId.from_int(model.ports[port].requester_id)
    tlp.tag = tag
    return tlp


def _request_tlp(model, port, piece, tag):
    tlp = _tlp(model, port, TlpType.MEM_READ_64, tag)
    tlp.length = piece.length
    tlp.first_be = piece.first_be
    tlp.last_be = piece.last_be
    tlp.address = piece.address
    return tlp


def _send(model, port, piece, tag, cycle):
    return model.on_request(port, _request_tlp(model, port, piece, tag), cycle)


def _held_case():
    """ID 8 open at port 0, then ID 8 and ID 7 read the same bytes from port 1."""
    model = _model()
    blocking, _ = _read(model, 8, 0, 0x0, 1, 10)
    held, held_pieces = _read(model, 8, 1, 0x33C0, 1, 30)
    passing, passing_pieces = _read(model, 7, 1, 0x33C0, 2, 50)
    return model, blocking, held, held_pieces, passing, passing_pieces


def test_read_of_another_id_passes_a_held_read_with_the_same_header():
    model, blocking, held, held_pieces, passing, passing_pieces = _held_case()
    assert held.held and not passing.held
    assert held_pieces[0].address == passing_pieces[0].address
    assert _send(model, 1, passing_pieces[0], 1, 70) is passing_pieces[0]
    assert _send(model, 1, passing_pieces[1], 2, 72) is passing_pieces[1]
    model.burst_answered(blocking, 600)
    assert not held.held and held.hold_end == 600
    assert _send(model, 1, held_pieces[0], 3, 610) is held_pieces[0]
    assert not model.errors
    assert model.shared_headers == 0


def test_held_read_sent_before_its_release_is_reported():
    model, _, held, held_pieces, passing, passing_pieces = _held_case()
    _send(model, 1, passing_pieces[0], 1, 70)
    _send(model, 1, passing_pieces[1], 2, 72)
    _send(model, 1, held_pieces[0], 3, 80)
    assert model.errors and "still holds" in model.errors[0]


def test_reads_of_one_id_out_of_order_are_reported():
    model = _model()
    _, first = _read(model, 3, 1, 0x1000, 1, 10)
    _, second = _read(model, 3, 1, 0x2000, 1, 12)
    _send(model, 1, second[0], 1, 40)
    assert model.errors and "address" in model.errors[0]


def test_same_header_goes_to_the_read_that_reached_the_port_first():
    model = _model()
    _, older = _read(model, 2, 1, 0x400, 1, 10)
    _, younger = _read(model, 5, 1, 0x400, 1, 12)
    assert _send(model, 1, younger[0], 1, 40) is older[0]
    assert _send(model, 1, older[0], 2, 42) is younger[0]
    assert model.shared_headers == 1
    assert not model.errors


def test_released_read_follows_reads_accepted_during_its_hold():
    model = _model()
    blocking, _ = _read(model, 8, 0, 0x0, 1, 10)
    held, held_pieces = _read(model, 8, 1, 0x800, 1, 20)
    _, during = _read(model, 4, 1, 0x800, 1, 30)
    model.burst_answered(blocking, 40)
    assert _send(model, 1, during[0], 1, 50) is during[0]
    assert _send(model, 1, held_pieces[0], 2, 52) is held_pieces[0]
    assert model.shared_headers == 1
    assert not model.errors


def _release_beside(passing_cycle):
    """ID 8 is held at port 1 until its port 0 read returns RLAST in cycle 100, and ID 7 reads
    other bytes from port 1 in `passing_cycle`."""
    model = _model()
    blocking, _ = _read(model, 8, 0, 0x0, 1, 10)
    held, held_pieces = _read(model, 8, 1, 0x800, 1, 20)
    if passing_cycle < 100:
        _, passing_pieces = _read(model, 7, 1, 0x2000, 1, passing_cycle)
    model.burst_answered(blocking, 100)
    if passing_cycle >= 100:
        _, passing_pieces = _read(model, 7, 1, 0x2000, 1, passing_cycle)
    assert held.hold_end == held.hold_late == 100
    return model, held_pieces[0], passing_pieces[0]


@pytest.mark.parametrize("passing_cycle,passing_first", [(98, True), (99, False), (99, True)])
def test_read_accepted_before_a_releasing_rlast(passing_cycle, passing_first):
    """A read accepted two cycles before the RLAST reaches the port ahead of the read it
    releases. One accepted in the cycle before may reach it on either side."""
    model, held, passing = _release_beside(passing_cycle)
    order = [passing, held] if passing_first else [held, passing]
    for tag, piece in enumerate(order):
        assert _send(model, 1, piece, tag + 1, 110 + tag) is piece
    assert not model.errors


def test_released_read_ahead_of_a_read_accepted_two_cycles_before_its_rlast_is_reported():
    model, held, passing = _release_beside(98)
    _send(model, 1, held, 1, 110)
    assert len(model.errors) == 1
    assert "left ahead of AR 3 (id 0x7" in model.errors[0]
    assert "held until cycle 100" in model.errors[0]


@pytest.mark.parametrize("passing_cycle", [129, 130])
def test_read_accepted_a_rotation_after_a_releasing_rlast(passing_cycle):
    """The released read reaches the read queue's list within 32 cycles of the RLAST, ahead of
    a read accepted 30 cycles after the RLAST, which reaches the queue 3 cycles later."""
    model, held, passing = _release_beside(passing_cycle)
    _send(model, 1, passing, 1, 140)
    if passing_cycle == 129:
        assert not model.errors
    else:
        assert len(model.errors) == 1
        assert "left ahead of AR 2 (id 0x8" in model.errors[0]


@pytest.mark.parametrize("late_cycle,joined", [(140, True), (170, False)])
def test_read_behind_released_reads_of_its_id(late_cycle, joined):
    """Two reads of ID 8 released by one RLAST in cycle 100 may wait aside until 161, and a
    read of ID 8 accepted by then joins them, so a read of ID 7 released in cycle 200 may
    reach the port before it. One accepted later goes straight to the port's list."""
    model = _model()
    blocking, _ = _read(model, 8, 0, 0x0, 1, 10)
    other_blocking, _ = _read(model, 7, 0, 0x40, 1, 12)
    first = _read(model, 8, 1, 0x1000, 1, 20)[1][0]
    second = _read(model, 8, 1, 0x1040, 1, 21)[1][0]
    released = _read(model, 7, 1, 0x2000, 1, 22)[1][0]
    model.burst_answered(blocking, 100)
    late, late_pieces = _read(model, 8, 1, 0x3000, 1, late_cycle)
    assert late.behind_release == joined
    model.burst_answered(other_blocking, 200)
    for tag, piece in enumerate([first, second, released, late_pieces[0]]):
        assert _send(model, 1, piece, tag + 1, 210 + tag) is piece
    if joined:
        assert not model.errors
    else:
        assert len(model.errors) == 1
        assert "left ahead of AR 6 (id 0x8" in model.errors[0]


# Reads of two IDs that were never held
@pytest.mark.parametrize("in_order", [True, False])
def test_reads_of_two_ids_keep_ar_order(in_order):
    model = _model()
    _, older = _read(model, 2, 1, 0x1000, 1, 10)
    _, younger = _read(model, 5, 1, 0x2000, 4, 12)
    pieces = [older[0], younger[0]] if in_order else [younger[0], older[0]]
    for tag, piece in enumerate(pieces):
        assert _send(model, 1, piece, tag + 1, 40 + tag) is piece
    if in_order:
        assert not model.errors
    else:
        assert len(model.errors) == 1 and "left ahead of AR 1" in model.errors[0]


def test_piece_of_a_younger_read_between_pieces_of_an_older_one_is_reported():
    model = _model()
    _, older = _read(model, 2, 1, 0x1E00, 16, 10)
    _, younger = _read(model, 5, 1, 0x4000, 1, 12)
    assert len(older) == 2
    _send(model, 1, older[0], 1, 40)
    _send(model, 1, younger[0], 2, 41)
    assert model.errors and "left ahead of AR 1" in model.errors[0]


# Identical MRds of two IDs at the end of a hold
def _completion(model, port, piece, tag, value):
    tlp = _tlp(model, port, TlpType.CPL_DATA, tag)
    tlp.byte_count = piece.byte_count
    tlp.lower_address = piece.lower_addr
    tlp.set_data(bytes([value]) * piece.byte_count)
    return model.on_completion(port, tlp, 0)


def _beat(value):
    return int.from_bytes(bytes([value]) * 64, "little")


def _hold_end_case(passing_beats, passing_cycle, offset=0x33C0, held_beats=1):
    """ID 8 is held at port 1 until its port 0 read returns RLAST at cycle 100, and ID 7 reads
    the same bytes from port 1 around then."""
    model = _model()
    blocking, _ = _read(model, 8, 0, 0x0, 1, 10)
    held, held_pieces = _read(model, 8, 1, offset, held_beats, 20)
    _send(model, 0, model.pieces[0], 9, 30)
    _completion(model, 0, model.pieces[0], 9, 0x55)
    model.on_r(8, _beat(0x55), 0, 1, 100)
    assert held.hold_end == 100
    _, passing_pieces = _read(model, 7, 1, offset, passing_beats, passing_cycle)
    return model, held_pieces, passing_pieces


def _answer(model, arid, value, beats, cycle):
    for beat in range(beats):
        model.on_r(arid, _beat(value), 0, int(beat == beats - 1), cycle + beat)


@pytest.mark.parametrize("first_id,second_id", [(8, 7), (7, 8)])
def test_identical_mrds_at_a_hold_end_in_either_order(first_id, second_id):
    """Either read may own the first of the two identical MRds. Tag 2 completes first, and R
    returns its data for the read that owned the second MRd."""
    model, held_pieces, _ = _hold_end_case(1, 102)
    for tag, cycle in ((1, 110), (2, 112)):
        _send(model, 1, held_pieces[0], tag, cycle)
    _completion(model, 1, held_pieces[0], 2, 0x22)
    model.on_r(second_id, _beat(0x22), 0, 1, 130)
    _completion(model, 1, held_pieces[0], 1, 0x11)
    model.on_r(first_id, _beat(0x11), 0, 1, 140)
    assert not model.errors
    assert model.check_idle() == []
    assert model.port_models[1].order.ambiguous == 1


def test_identical_mrd_of_a_two_piece_read_at_a_hold_end():
    """ID 7's read has a second piece, which may follow its first only. If ID 7's first piece
    took the first TLP, the released read's identical MRd comes after both."""
    model, held_pieces, passing_pieces = _hold_end_case(2, 101)
    assert len(passing_pieces) == 2
    _send(model, 1, passing_pieces[0], 1, 110)
    _send(model, 1, passing_pieces[1], 2, 111)
    _send(model, 1, held_pieces[0], 3, 112)
    assert not model.errors
    for tag, piece, value in ((1, held_pieces[0], 0x11), (2, passing_pieces[1], 0x44),
                              (3, held_pieces[0], 0x33)):
        _completion(model, 1, piece, tag, value)
    model.on_r(8, _beat(0x33), 0, 1, 130)
    model.on_r(7, _beat(0x11), 0, 0, 140)
    model.on_r(7, _beat(0x44), 0, 1, 141)
    assert not model.errors
    assert model.check_idle() == []


def test_identical_mrds_well_before_a_hold_end_keep_ar_order():
    """A read accepted long before the hold ends is ahead of the released read, so the first
    TLP is its own and the other ID's data cannot be explained by a trade."""
    model = _model()
    _read(model, 8, 0, 0x0, 1, 10)
    _, held_pieces = _read(model, 8, 1, 0x33C0, 1, 20)
    _send(model, 0, model.pieces[0], 9, 30)
    _, passing_pieces = _read(model, 7, 1, 0x33C0, 1, 40)
    _completion(model, 0, model.pieces[0], 9, 0x55)
    model.on_r(8, _beat(0x55), 0, 1, 100)
    assert _send(model, 1, held_pieces[0], 1, 110) is passing_pieces[0]
    assert _send(model, 1, held_pieces[0], 2, 112) is held_pieces[0]
    assert model.port_models[1].order.ambiguous == 0
    _completion(model, 1, held_pieces[0], 1, 0x11)
    model.on_r(8, _beat(0x11), 0, 1, 130)
    assert model.errors and "before its completion" in model.errors[0]


def test_held_read_is_ordered_from_the_end_of_its_hold():
    """A posted write whose B came after the held read's AR but before its hold ended is
    earlier than the read's MRd."""
    model, blocking, held, held_pieces, _, passing_pieces = _held_case()
    write = SimpleNamespace(b_cycle=300, done_cycle=-1, received=[], settings=model.ports[1],
                            aw=SimpleNamespace(serial=1, id=0, addr=0))
    model.writes.posted[1].append(write)
    model.burst_answered(blocking, 600)
    for index, piece in enumerate(passing_pieces + held_pieces):
        sent = _send(model, 1, piece, index + 1, 610 + index)
        model.ordering.on_tx(1, _request_tlp(model, 1, piece, index + 1), 610 + index,
                             sent.entered)
        if piece is passing_pieces[-1]:
            assert not model.errors
    assert held.hold_end == 600 and held_pieces[0].entered == 600
    assert model.errors and "passed the posted write" in model.errors[0]


def test_identical_data_at_a_hold_end_and_the_freed_tag_reused():
    """Both TLPs carry the same data, so R cannot tell them apart. The block then hands out
    again the tag of the read it answered first, which shows which TLP that read had."""
    model, held_pieces, passing_pieces = _hold_end_case(8, 102, 0x3400, 8)
    _send(model, 1, held_pieces[0], 1, 110)
    _send(model, 1, passing_pieces[0], 2, 112)
    for tag in (1, 2):
        _completion(model, 1, held_pieces[0], tag, 0x11)
    _answer(model, 7, 0x11, 8, 130)
    _, later = _read(model, 3, 1, 0x8000, 1, 140)
    _send(model, 1, later[0], 1, 150)
    _completion(model, 1, later[0], 1, 0x66)
    _answer(model, 8, 0x11, 8, 160)
    _answer(model, 3, 0x66, 1, 170)
    assert not model.errors
    assert model.check_idle() == []


@pytest.mark.parametrize("held_reads", [1, 31])
def test_read_accepted_beside_held_reads(held_reads):
    """A read that is never held reaches its port at its AR, also when it takes the last entry
    of the read queue beside 31 held reads, so a held read released later must not pass it."""
    model = _model()
    _read(model, 8, 0, 0x0, 1, 10)
    _send(model, 0, model.pieces[0], 9, 12)
    held = [_read(model, 8, 1, 0x1000 + 0x40 * index, 1, 20 + index)[1][0]
            for index in range(held_reads)]
    _, late_pieces = _read(model, 5, 1, 0x8000, 1, 60)
    _completion(model, 0, model.pieces[0], 9, 0x55)
    model.on_r(8, _beat(0x55), 0, 1, 100)
    _send(model, 1, held[0], 1, 200)
    assert model.errors
    assert _send(model, 1, late_pieces[0], 2, 201) is late_pieces[0]


# Timeout in the non-posted queue
SLVERR = 2


def _queued_read(ticks):
    """One read of port 1 whose MRd waits for credits, and the earliest cycle of its timeout."""
    model = _model()
    model.ports[1].timeout_ticks = ticks
    _, pieces = _read(model, 5, 1, 0x40, 1, 10)
    return model, pieces[0], 10 + (ticks - 1) * model.ports[1].tick_period(model.build)


def test_read_timed_out_in_the_queue_sends_its_mrd_later():
    """The read is answered with an error before its MRd leaves. The MRd still leaves, and its
    completion meets a quarantined tag."""
    model, piece, earliest = _queued_read(4)
    model.on_r(5, _beat(0xFF), SLVERR, 1, earliest)
    assert not model.errors
    _send(model, 1, piece, 3, earliest + 100)
    tracker = model.port_models[1].tracker
    assert piece.state == "retired"
    assert tracker.reuse_after[3] == tracker.quarantine_end(piece)
    assert _completion(model, 1, piece, 3, 0x11) == "unexpected"
    counters = model.registers.counters[1]
    assert (counters["timeout"], counters["unexpected"]) == (1, 1)
    assert not model.errors
    assert model.check_idle() == []


def test_read_answered_before_its_timeout_and_its_mrd_is_reported():
    model, piece, earliest = _queued_read(4)
    model.on_r(5, _beat(0xFF), SLVERR, 1, earliest - 1)
    assert any("never sent" in error for error in model.errors)


def test_read_timed_out_in_the_queue_whose_mrd_never_leaves_is_reported():
    model, piece, earliest = _queued_read(4)
    model.on_r(5, _beat(0xFF), SLVERR, 1, earliest)
    assert not model.errors
    assert "port 1: 1 pieces never sent" in model.check_idle()


# TAG_LIMIT counts quarantined tags
def _limit_case(limit):
    """Port 1 with a timeout of 4 ticks and TAG_LIMIT `limit`. ID 5 times out on tag 3, so
    the tag is quarantined once its error beat is taken."""
    model = _model()
    settings = model.ports[1]
    settings.timeout_ticks = 4
    settings.tag_limit = limit
    _, pieces = _read(model, 5, 1, 0x40, 1, 10)
    _send(model, 1, pieces[0], 3, 20)
    answered = 10 + 4 * settings.tick_period(model.build)
    model.on_r(5, _beat(0xFF), SLVERR, 1, answered)
    tracker = model.port_models[1].tracker
    assert pieces[0].state == "retired" and tracker.reuse_after[3] > answered
    assert not model.errors
    return model, tracker.reuse_after[3]


def test_quarantined_tag_counts_against_tag_limit():
    model, free_from = _limit_case(2)
    _, second = _read(model, 6, 1, 0x1000, 1, free_from - 500)
    _send(model, 1, second[0], 4, free_from - 490)
    assert not model.errors
    _, third = _read(model, 7, 1, 0x2000, 1, free_from - 400)
    _send(model, 1, third[0], 5, free_from - 390)
    assert any("3 tags not free with tag_limit 2" in error for error in model.errors)


def test_tag_limit_room_once_the_quarantine_ends():
    model, free_from = _limit_case(2)
    _, second = _read(model, 6, 1, 0x1000, 1, free_from - 500)
    _send(model, 1, second[0], 4, free_from - 490)
    _, third = _read(model, 7, 1, 0x2000, 1, free_from - 10)
    _send(model, 1, third[0], 5, free_from)
    assert not model.errors


def test_tag_limit_leaves_out_a_tag_answered_into_the_r_buffer():
    """The last beat of ID 6 waits for RREADY, but its tag is free once the beat is in the
    port's R output buffer, so with TAG_LIMIT 1 ID 7 may take another tag."""
    model = _model()
    model.ports[1].tag_limit = 1
    _, first = _read(model, 6, 1, 0x1000, 1, 10)
    _send(model, 1, first[0], 4, 20)
    _completion(model, 1, first[0], 4, 0x44)
    _, second = _read(model, 7, 1, 0x2000, 1, 30)
    _send(model, 1, second[0], 5, 40)
    assert not model.errors
    _, third = _read(model, 8, 1, 0x3000, 1, 50)
    _send(model, 1, third[0], 6, 60)
    assert any("2 tags not free with tag_limit 1" in error for error in model.errors)
