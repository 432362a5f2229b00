"""The completion-to-R latency check of the model, driven without a simulator."""

from types import SimpleNamespace

from cocotbext.pcie.core.tlp import Tlp, TlpType

from model import BuildConfig
from model.latency import ATTR_RO, LatencyCheck
from model.outbound import Piece


class _Model:
    def __init__(self):
        self.build = BuildConfig()
        self.containment = SimpleNamespace(episodes=[[] for _ in range(self.build.ports)])
        self.errors = []

    def error(self, text):
        self.errors.append(text)


def _check():
    model = _Model()
    return model, LatencyCheck(model)


def _piece(check, rid, port=0, beats=1, serial=1):
    ar = SimpleNamespace(id=rid, serial=serial, addr=0x1000 * serial)
    piece = Piece(ar, port, "mem", [(64 * index, 64 * index + 63) for index in range(beats)],
                  True)
    check.on_piece(rid, piece)
    piece.state = "waiting"
    return piece


def _complete(check, piece, cycle, attr=0):
    check.on_completion(piece.port, piece, SimpleNamespace(attr=attr))
    piece.state = "complete"
    piece.outcome = "data"
    piece.final_rx_cycle = cycle


def _stream(check, piece, start):
    """R beats of a piece from the start cycle, updated as the model updates them."""
    for index in range(len(piece.beats)):
        cycle = start + index
        if index == 0:
            piece.first_r_cycle = cycle
        piece.beats_sent += 1
        if piece.beats_sent == len(piece.beats):
            piece.answered_cycle = cycle
        check.on_r(piece, cycle)
    return start + len(piece.beats)


def _posted(check, port, fmt_type=TlpType.MEM_WRITE_64):
    tlp = Tlp()
    tlp.fmt_type = fmt_type
    check.on_rx(port, tlp)


def test_lone_piece_within_and_past_the_bound():
    model, check = _check()
    inside = _piece(check, 1, serial=1)
    _complete(check, inside, 100)
    _stream(check, inside, 108)
    late = _piece(check, 2, serial=2)
    _complete(check, late, 200)
    _stream(check, late, 209)
    assert check.checked == 2 and check.worst == 9
    assert len(model.errors) == 1 and "AR 2" in model.errors[0]


def _behind_other_port(gap):
    """Errors of a piece that starts R the given cycles after a long piece of another port."""
    model, check = _check()
    other = _piece(check, 5, port=1, beats=16, serial=1)
    _complete(check, other, 90)
    waiting = _piece(check, 6, port=0, serial=2)
    _complete(check, waiting, 100)
    end = _stream(check, other, 98)
    _stream(check, waiting, end + gap)
    return model.errors


def test_piece_of_another_port_moves_the_deadline_to_the_cycle_after_it():
    assert not _behind_other_port(0)
    assert len(_behind_other_port(1)) == 1


def test_own_port_piece_that_became_ready_later_does_not_move_the_deadline():
    model, check = _check()
    first = _piece(check, 1, serial=1)
    _complete(check, first, 100)
    second = _piece(check, 2, beats=16, serial=2)
    _complete(check, second, 102)
    end = _stream(check, second, 104)
    _stream(check, first, end)
    assert len(model.errors) == 1 and "AR 1" in model.errors[0]


def test_own_port_piece_that_was_ready_first_moves_the_deadline():
    model, check = _check()
    first = _piece(check, 1, beats=16, serial=1)
    _complete(check, first, 100)
    second = _piece(check, 2, serial=2)
    _complete(check, second, 102)
    end = _stream(check, first, 104)
    _stream(check, second, end)
    assert not model.errors and check.checked == 2


def test_rready_low_leaves_the_piece_out():
    model, check = _check()
    piece = _piece(check, 1)
    _complete(check, piece, 100)
    check.on_r_stall(104)
    _stream(check, piece, 120)
    assert not model.errors and check.checked == 0
    assert check.left_out["RREADY low"] == 1


def test_piece_behind_an_open_read_of_its_id_is_left_out():
    model, check = _check()
    head = _piece(check, 1, serial=1)
    behind = _piece(check, 1, serial=2)
    _complete(check, behind, 100)
    _complete(check, head, 200)
    _stream(check, head, 205)
    _stream(check, behind, 206)
    assert not model.errors and check.checked == 1
    assert check.left_out["earlier read of its ID open"] == 1


def test_barrier_counts_as_passed_only_after_the_write_b():
    model, check = _check()
    _posted(check, 0)
    held = _piece(check, 1, serial=1)
    _complete(check, held, 100)
    check.on_dma_b(0, 150)
    _stream(check, held, 160)
    passed = _piece(check, 2, serial=2)
    _complete(check, passed, 200)
    _stream(check, passed, 209)
    assert check.left_out["barrier not passed for certain"] == 1
    assert check.checked == 1 and len(model.errors) == 1 and "AR 2" in model.errors[0]


def test_relaxed_ordering_completion_waits_for_no_write():
    model, check = _check()
    _posted(check, 0)
    piece = _piece(check, 1)
    _complete(check, piece, 100, attr=ATTR_RO)
    _stream(check, piece, 110)
    assert check.checked == 1 and len(model.errors) == 1


def test_write_b_retires_the_message_ahead_of_it():
    model, check = _check()
    _posted(check, 0, TlpType.MSG_TO_RC)
    _posted(check, 0)
    check.on_dma_b(0, 50)
    piece = _piece(check, 1)
    _complete(check, piece, 100)
    _stream(check, piece, 120)
    assert check.checked == 1 and len(model.errors) == 1


def test_message_behind_the_last_write_keeps_the_barrier_unknown():
    model, check = _check()
    _posted(check, 0)
    _posted(check, 0, TlpType.MSG_TO_RC)
    check.on_dma_b(0, 50)
    piece = _piece(check, 1)
    _complete(check, piece, 100)
    _stream(check, piece, 120)
    assert not model.errors
    assert check.left_out["barrier not passed for certain"] == 1


def test_more_b_than_writes_leaves_the_port_barrier_unknown():
    model, check = _check()
    _posted(check, 0)
    check.on_dma_b(0, 40)
    check.on_dma_b(0, 50)
    piece = _piece(check, 1)
    _complete(check, piece, 100)
    _stream(check, piece, 120)
    assert not model.errors
    assert check.left_out["barrier not passed for certain"] == 1
