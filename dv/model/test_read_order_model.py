"""Request TLP order of the model against the front end's read queue, without a simulator."""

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


def _send(model, port, piece, tag, cycle):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64
    tlp.requester_id = PcieId.from_int(model.ports[port].requester_id)
    tlp.tag = tag
    tlp.length = piece.length
    tlp.first_be = piece.first_be
    tlp.last_be = piece.last_be
    tlp.address = piece.address
    return model.on_request(port, tlp, cycle)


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
