"""Checks of the error block and containment model on their own, without a simulator."""

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from model import BuildConfig, TclModel
from model.containment import ANSWER_MARGIN, GRACE
from model.errors import (CONTAIN_CTRL, CONTAIN_STATUS, ERR_COUNT_BASE, ERR_FIRST, ERR_HEADER0,
                          ERR_MASK, ERR_SEVERITY0, ERR_STATUS, KIND, PortErrorBlock,
                          error_register, severity_reset)
from model.frontend import BURST_INCR, RESP_SLVERR, ArRecord
from model.registers import port_register, STATUS, TAGS_OUT
from model.writes import AwRecord


ONES = (1 << 512) - 1


def _model():
    model = TclModel(BuildConfig())
    model.containment.built = True
    clock = {"cycle": 0}
    model.containment.now = lambda: clock["cycle"]
    for port, settings in enumerate(model.ports):
        settings.windows[0].enable = True
        settings.windows[0].base = 0x1_0000_0000 * (port + 1)
        settings.windows[0].limit = settings.windows[0].base + 0xFFFF_FFFF
        settings.requester_id = port << 3
    return model, clock


def _contained(port, disable_cycle=102):
    """A model whose port is contained by software in cycle 100, with link_disable_o seen
    high in disable_cycle."""
    model, _ = _model()
    model.containment.trigger(port, 100, "software")
    model.containment.observe_disable(port, 1, disable_cycle)
    return model, model.ports[port].windows[0].base


def _request(model, port, piece):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64
    tlp.requester_id = PcieId.from_int(model.ports[port].requester_id)
    tlp.tag = 5
    tlp.length = piece.length
    tlp.first_be = piece.first_be
    tlp.last_be = piece.last_be
    tlp.address = piece.address
    return tlp


def test_severity_reset_and_kinds():
    block = PortErrorBlock(0)
    assert severity_reset(0) == 0x4669_5555
    assert severity_reset(1) == 2
    assert not block.occur("MALFORMED_TLP", 10, 0x1234)
    assert not block.occur("UR_CPL", 11, 0x5678)
    assert block.occur("RX_OVERFLOW", 12, 0x9ABC)
    assert block.read_value(ERR_STATUS) == 0b10_0001_0001
    assert block.read_value(ERR_FIRST) == {(1 << 31) | 0, (1 << 31) | 4, (1 << 31) | 9}
    assert block.settle_first((1 << 31) | 4, [0x5678, 0, 0, 0])
    block.write(ERR_FIRST, 1 << 31, 0xF)
    assert block.read_value(ERR_FIRST) == {4}
    assert block.read_value(ERR_HEADER0) == {0x5678}
    assert block.read_value(ERR_COUNT_BASE + 4 * KIND["UR_CPL"].code) == 1


def test_mask_counts_only_and_w1c():
    block = PortErrorBlock(0)
    block.write(ERR_MASK, 1 << KIND["MALFORMED_TLP"].code, 0xF)
    assert not block.occur("MALFORMED_TLP", 5, 0xAB)
    assert block.read_value(ERR_STATUS) == 0
    assert block.read_value(ERR_FIRST) == 0
    assert block.read_value(ERR_COUNT_BASE) == 1
    block.occur("TIMEOUT", 6)
    block.occur("TIMEOUT", 6)
    assert block.read_value(ERR_COUNT_BASE + 4 * KIND["TIMEOUT"].code) == 2
    assert block.read_value(ERR_HEADER0) == {0}
    block.write(ERR_STATUS, 1 << KIND["TIMEOUT"].code, 0xF)
    assert block.read_value(ERR_STATUS) == 0


def test_message_enables():
    block = PortErrorBlock(0)
    assert block.occur("MSG_ERR_FATAL", 1, 0)
    assert not block.occur("MSG_ERR_NONFATAL", 2, 0)
    block.write(CONTAIN_CTRL, 1 << 3, 0xF)
    assert not block.occur("MSG_ERR_FATAL", 3, 0)
    assert block.occur("MSG_ERR_NONFATAL", 4, 0)
    block.write(ERR_SEVERITY0, 0xFFFF_FFFF, 0xF)
    assert not block.occur("MSG_ERR_COR", 5, 0)


def test_flush_answers_and_release_rule():
    model, clock = _model()
    containment = model.containment
    port = 1
    base = model.ports[port].windows[0].base
    ar = ArRecord(3, base + 0x100, 1, 6, 1, False, cycle=10)
    _, pieces = model.on_ar(ar)
    model.on_request(port, _request(model, port, pieces[0]), 14)
    assert not model.errors

    # Trigger, and the link disable follows within the grace window
    clock["cycle"] = 100
    containment.trigger(port, 100, "software")
    containment.observe_disable(port, 1, 104)
    assert containment.state(port, 110) == {1, 2}
    registers = model.registers
    assert registers.read_value(port_register(port, STATUS)) == {0, 2}

    # SLVERR beats are the answer, and the answer time is counted from the trigger
    model.on_r(3, ONES, 2, 0, 100 + GRACE + 6)
    model.on_r(3, ONES, 2, 1, 100 + GRACE + 7)
    assert not model.errors
    [(piece, elapsed, limit)] = containment.answer_times()
    assert elapsed == GRACE + 7 and limit > ANSWER_MARGIN
    assert model.port_models[port].tracker.lookup(5).state == "retired"

    # A release that falls before it was written is early
    containment.observe_disable(port, 0, 200)
    assert any("released before" in text for text in model.errors)


def test_new_reads_answered_locally_and_state():
    model, clock = _model()
    containment = model.containment
    port = 2
    base = model.ports[port].windows[0].base
    clock["cycle"] = 50
    model.registers.write(error_register(port, CONTAIN_CTRL), 1 | 4, False)
    containment.observe_disable(port, 1, 52)
    ar = ArRecord(7, base + 0x40, 0, 6, 1, False, cycle=50 + GRACE + 10)
    _, pieces = model.on_ar(ar)
    assert pieces[0] not in model.port_models[port].expected
    model.on_r(7, 0, 2, 1, 50 + GRACE + 20)
    assert any("not an error beat" in text for text in model.errors)
    model.errors.clear()
    _, pieces = model.on_ar(ArRecord(7, base + 0x80, 0, 6, 1, False, cycle=50 + GRACE + 30))
    model.on_r(7, ONES, 2, 1, 50 + GRACE + 40)
    assert not model.errors
    clock["cycle"] = 50 + GRACE + 40 + containment.walk_limit() + 1
    assert model.registers.read_value(error_register(port, CONTAIN_STATUS)) == {2}
    clock["cycle"] += 10
    model.registers.write(error_register(port, CONTAIN_CTRL), 2 | 4, False)
    assert containment.release_allowed(port, clock["cycle"])
    containment.observe_disable(port, 0, clock["cycle"] + 5)
    assert not model.errors
    assert containment.current(port) is None


def test_data_after_trigger_is_an_error():
    model, clock = _model()
    port = 0
    base = model.ports[port].windows[0].base
    _, pieces = model.on_ar(ArRecord(4, base, 0, 6, 1, False, cycle=5))
    model.on_request(port, _request(model, port, pieces[0]), 9)
    clock["cycle"] = 40
    model.containment.trigger(port, 40, "software")
    model.on_r(4, 0, 0, 1, 40 + GRACE + 1)
    assert any("not an error beat" in text for text in model.errors)


def test_picked_piece_waits_behind_busy_r():
    model, clock = _model()
    base = [model.ports[port].windows[0].base for port in range(2)]
    _, waiting = model.on_ar(ArRecord(4, base[0], 0, 6, 1, False, cycle=5))
    _, busy = model.on_ar(ArRecord(5, base[1], 39, 6, 1, False, cycle=6))
    model.on_request(0, _request(model, 0, waiting[0]), 9)
    model.on_request(1, _request(model, 1, busy[0]), 10)
    model.containment.trigger(0, 40, "software")

    # A data answer one cycle after other beats filled R since the grace window is accepted
    busy[0].state = "complete"
    busy[0].outcome = "data"
    start = 40 + GRACE - 2
    for index in range(len(busy[0].beats)):
        model.containment.on_r(5, 0, 0, 0, start + index)
    waiting[0].contain_mode = None
    assert model.containment._affecting(waiting[0], start + 40) is not None
    model.containment.r_busy_since = start
    model.containment.previous_r_cycle = start + 39
    episode = model.containment.current(0)
    assert not episode.error_seen
    model.containment.on_r(4, 0, 0, 1, start + 40)
    assert getattr(waiting[0], "contain_mode", None) == "normal"


def test_read_accepted_as_the_release_falls():
    port = 3
    model, base = _contained(port)
    containment = model.containment
    containment.request_release(port, 110)

    # Taken as a local answer until the release shows in the same cycle
    _, pieces = model.on_ar(ArRecord(8, base, 3, 6, 1, False, cycle=600))
    assert pieces[0].contain_mode == "error"
    assert pieces[0] not in model.port_models[port].expected
    containment.observe_disable(port, 0, 600)
    assert pieces[0] in model.port_models[port].expected
    model.on_request(port, _request(model, port, pieces[0]), 620)
    assert not model.errors

    pieces[0].state = "complete"
    pieces[0].outcome = "data"
    assert containment.on_r(8, 0, 0, 0, 900) is None
    assert pieces[0].contain_mode == "normal"

    # A read accepted well inside the episode stays a local answer
    other = 2
    containment.trigger(other, 1000, "software")
    containment.observe_disable(other, 1, 1002)
    containment.request_release(other, 1010)
    _, inside = model.on_ar(ArRecord(9, model.ports[other].windows[0].base, 0, 6, 1, False,
                                     cycle=1100))
    containment.observe_disable(other, 0, 1100 + GRACE + 1)
    assert inside[0].contain_mode == "error"
    assert inside[0] not in model.port_models[other].expected
    assert not model.errors


def test_read_taken_after_the_release_answers_normally():
    model, clock = _model()
    containment = model.containment
    port = 1
    base = model.ports[port].windows[0].base
    _, held = model.on_ar(ArRecord(6, base, 0, 6, 1, False, cycle=50))
    _, unsent = model.on_ar(ArRecord(7, base + 0x40, 0, 6, 1, False, cycle=51))
    containment.trigger(port, 100, "software")
    episode = containment.current(port)
    episode.release = 400
    model.on_request(port, _request(model, port, held[0]), 450)
    assert not model.errors

    # Data for the read whose TLP left after the release, an error for the other one
    held[0].state = "complete"
    held[0].outcome = "data"
    assert containment.on_r(6, 0, 0, 1, 700) is None
    assert held[0].contain_mode == "normal"
    containment.on_r(7, 0, 0, 1, 300)
    assert any("not an error beat" in text for text in model.errors)


def test_write_responses_around_an_episode():
    model, clock = _model()
    containment = model.containment
    base = model.ports[0].windows[0].base

    class Burst:
        port = 0
        kind = "mem"
        resp = 0

        def __init__(self, aw_cycle, last_w_cycle):
            self.aw = ArRecord(1, base, 0, 6, 1, False, cycle=aw_cycle)
            self.last_w_cycle = last_w_cycle

    containment.trigger(0, 100, "software")
    assert containment.write_responses(Burst(10, 20), 30) is None
    assert containment.write_responses(Burst(90, 95), 105) == {0, 2}
    assert containment.write_responses(Burst(90, 120), 130) == {2}
    assert containment.write_responses(Burst(200, 210), 220) == {2}
    containment.observe_disable(0, 1, 101)
    containment.episodes[0][-1].release = 400
    assert containment.write_responses(Burst(500, 510), 520) is None
    assert containment.write_responses(Burst(300, 390), 405) == {2}


def _mwr(model, port, address):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64
    tlp.requester_id = PcieId.from_int(model.ports[port].requester_id)
    tlp.address = address
    tlp.set_data(bytes(128))
    return tlp


def _write(model, awid, address, cycle):
    writes = model.writes
    burst = writes.on_aw(AwRecord(awid, address, 3, 6, BURST_INCR, cycle))
    for beat in range(4):
        writes.on_w(0, (1 << 64) - 1, beat == 3, cycle + 1 + beat)
    return burst


def test_write_refused_just_before_the_release():
    """The seed-11 case of contain_repeat_random: a write answered SLVERR at the head of AW
    while the port is contained, 15 cycles before a release that finds the port idle. It sends
    no TLP, so a read issued after its B goes out after the release without waiting for it,
    and a TLP of it after the release is an error."""
    port = 0
    model, base = _contained(port)
    containment = model.containment
    refused = _write(model, 0x70, base + 0x1000, 400)
    model.writes.on_b(0x70, RESP_SLVERR, 409)
    containment.request_release(port, 411)
    containment.observe_disable(port, 0, 415)
    assert refused.aw.cycle >= 415 - GRACE
    assert refused.discarded and refused not in model.writes.posted[port]
    assert not model.errors

    ar = ArRecord(0x60, base + 0x8000, 0, 6, 1, False, cycle=427)
    _, pieces = model.on_ar(ar)
    request = _request(model, port, pieces[0])
    model.on_request(port, request, 453)
    model.ordering.on_tx(port, request, 453, ar.cycle)
    assert not model.errors

    model.writes.claim_tx(port, _mwr(model, port, base + 0x1000), 460)
    assert any("no write outstanding" in text for text in model.errors)


def test_write_refused_with_its_b_after_the_release():
    """A write answered SLVERR at the head of AW just before the release whose B comes after
    it sends no TLP either, while a write accepted after the release must still send its own."""
    port = 1
    model, base = _contained(port)
    containment = model.containment
    containment.request_release(port, 300)
    refused = _write(model, 0x71, base + 0x1000, 410)
    containment.observe_disable(port, 0, 415)
    assert refused in model.writes.posted[port]
    model.writes.on_b(0x71, RESP_SLVERR, 421)
    assert refused.discarded and refused not in model.writes.posted[port]
    assert not model.errors

    live = _write(model, 0x72, base + 0x2000, 500)
    model.writes.on_b(0x72, 0, 508)
    ar = ArRecord(0x60, base + 0x8000, 0, 6, 1, False, cycle=510)
    _, pieces = model.on_ar(ar)
    request = _request(model, port, pieces[0])
    model.on_request(port, request, 530)
    model.ordering.on_tx(port, request, 530, ar.cycle)
    assert live in model.writes.posted[port]
    assert any("passed the posted write" in text for text in model.errors)


def test_not_built_predicts_no_episode():
    model = TclModel(BuildConfig())
    model.containment.built = False
    assert model.containment.trigger(0, 10, "software") is None
    assert model.containment.occur(0, "RX_OVERFLOW", 10, 0)
    assert model.containment.current(0) is None


def test_read_held_in_the_front_end_at_release():
    """A read held by the per-ID rule at the trigger is not the port's: the release need not
    wait for it. Once its hold ends after the release it must get its own data, and one whose
    hold ends while the port is contained must be answered before the release."""
    model, clock = _model()
    first = ArRecord(0x15, model.ports[0].windows[0].base, 0, 6, 1, False, cycle=10)
    model.on_ar(first)
    queued = ArRecord(0x15, model.ports[1].windows[0].base, 0, 6, 1, False, cycle=11)
    model.on_ar(queued)
    assert queued.held and not first.held
    containment = model.containment
    episode = containment.trigger(1, 100, "software")
    queued_piece = next(piece for piece in model.pieces if piece.ar is queued)
    assert queued_piece in episode.queued and queued_piece not in episode.affected
    containment.request_release(1, 101)
    assert containment.release_allowed(1, 200)

    # Its hold ends while the port is contained: the port must answer it before the release
    model.burst_answered(first, 150)
    assert not queued.held and queued.hold_end == 150
    assert queued_piece in episode.handed
    assert not containment.release_allowed(1, 150 + GRACE + 1)


def test_release_waits_for_a_read_without_a_tag():
    """Every tag is quarantined when the port is contained, and a read waits in the port for
    a tag. It borrows a quarantined one and is answered with errors, so the flush is not done
    before that answer, whatever the quarantines."""
    model, clock = _model()
    containment = model.containment
    port = 2
    base = model.ports[port].windows[0].base
    model.ports[port].timeout_ticks = 10
    tracker = model.port_models[port].tracker

    # Every tag timed out and quarantined before the trigger
    for tag in range(256):
        _, pieces = model.on_ar(ArRecord(tag % 8, base + 0x40 * tag, 0, 6, 1, False, cycle=10))
        piece = pieces[0]
        request = _request(model, port, piece)
        request.tag = tag
        model.on_request(port, request, 20 + tag)
        piece.beats_sent = len(piece.beats)
        piece.answered_cycle = 6000
        tracker.retire(piece, 6000, True)
    _, waiting = model.on_ar(ArRecord(9, base + 0x10000, 0, 6, 1, False, cycle=30))
    containment.trigger(port, 7000, "software")
    assert waiting[0] in containment.current(port).affected
    assert not containment.flush_done(port, 7500)

    # Answered with errors on a borrowed tag
    waiting[0].beats_sent = len(waiting[0].beats)
    waiting[0].answered_cycle = 7400
    assert containment.flush_done(port, 7500)


# Reads of one ID on both sides of a release
def _local_answer_across_release(release_cycle=300, local_cycle=200):
    """Port 2 is contained from cycle 100 and released at `release_cycle`. ID 4 reads it while
    it is contained, and after the release ID 4 and then ID 5 read it again."""
    port = 2
    model, base = _contained(port, disable_cycle=104)
    containment = model.containment
    local = ArRecord(4, base + 0x40, 0, 6, 1, False, cycle=local_cycle)
    model.on_ar(local)
    containment.request_release(port, 110)
    containment.observe_disable(port, 0, release_cycle)
    after = release_cycle + GRACE + 10
    held = ArRecord(4, base + 0x1000, 0, 6, 1, False, cycle=after)
    _, held_pieces = model.on_ar(held)
    _, passing = model.on_ar(ArRecord(5, base + 0x2000, 0, 6, 1, False, cycle=after + 10))
    return model, local, held, held_pieces[0], passing[0]


def _send(model, piece, tag, cycle):
    request = _request(model, 2, piece)
    request.tag = tag
    return model.on_request(2, request, cycle)


def test_read_after_release_waits_for_the_local_answer_of_its_id():
    """The local responder answers ID 4 for the contained port, so the ID 4 read after the
    release waits for that answer, and ID 5 reaches the port ahead of it."""
    model, local, held, held_piece, passing = _local_answer_across_release()
    assert local.targets == {"local"} and held.held
    assert _send(model, passing, 1, 340) is passing
    assert not model.errors
    model.on_r(4, ONES, RESP_SLVERR, 1, 400)
    assert not held.held and held.hold_end == 400 == held.hold_late
    assert _send(model, held_piece, 2, 410) is held_piece
    assert not model.errors


def test_read_sent_before_the_local_answer_of_its_id_is_reported():
    model, _, _, held_piece, _ = _local_answer_across_release()
    _send(model, held_piece, 1, 340)
    assert model.errors and "still holds" in model.errors[0]


def test_released_read_ahead_of_a_read_accepted_during_its_hold_is_reported():
    model, _, _, held_piece, passing = _local_answer_across_release()
    model.on_r(4, ONES, RESP_SLVERR, 1, 400)
    _send(model, held_piece, 1, 410)
    assert model.errors and "left ahead of AR 3" in model.errors[0]


def test_read_behind_a_read_of_open_target_may_be_held():
    """A read accepted just before the release may have gone to the port, so the next read
    of its ID may have been held or not, and may leave before or after a younger read."""
    for first in ("held", "passing"):
        model, local, held, held_piece, passing = _local_answer_across_release(local_cycle=290)
        assert local.targets == {2, "local"} and not held.held and held.hold_open
        order = [held_piece, passing] if first == "held" else [passing, held_piece]
        for tag, piece in enumerate(order):
            assert _send(model, piece, tag + 1, 340 + tag) is piece
        assert not model.errors


def test_read_to_contained_port_waits_for_its_id_at_the_port():
    model, clock = _model()
    port = 2
    base = model.ports[port].windows[0].base
    _, open_pieces = model.on_ar(ArRecord(6, base, 0, 6, 1, False, cycle=10))
    model.on_request(port, _request(model, port, open_pieces[0]), 20)
    model.containment.trigger(port, 100, "software")
    local = ArRecord(6, base + 0x40, 0, 6, 1, False, cycle=200)
    model.on_ar(local)
    assert local.targets == {"local"} and local.held


def _open_read(tag_limit=0):
    """Port 1 with its link up and a timeout of 4 ticks, and one read of ID 3 sent as an MRd
    in cycle 14."""
    model, clock = _model()
    port = 1
    model.ports[port].timeout_ticks = 4
    model.ports[port].tag_limit = tag_limit
    model.registers.link_up[port] = True
    base = model.ports[port].windows[0].base
    _, pieces = model.on_ar(ArRecord(3, base + 0x100, 0, 6, 1, False, cycle=10))
    model.on_request(port, _request(model, port, pieces[0]), 14)
    return model, clock, base, pieces[0]


def _flushed_and_released(link_dropped, tag=5, tag_limit=0):
    """Port 1 answers a read on tag 5 through the flush and is released, with its link kept up
    or taken down while it is contained. A new read then takes `tag`."""
    model, _, base, flushed = _open_read(tag_limit)
    containment = model.containment
    port = 1
    containment.trigger(port, 100, "software")
    containment.observe_disable(port, 1, 104)
    if link_dropped:
        model.registers.link_up[port] = False
        containment.observe_disable(port, 1, 112)
        model.registers.link_up[port] = True
    model.on_r(3, ONES, 2, 1, 100 + GRACE + 6)
    containment.request_release(port, 200)
    containment.observe_disable(port, 0, 400)
    assert not model.errors
    _, again = model.on_ar(ArRecord(4, base + 0x100, 0, 6, 1, False, cycle=420))
    request = _request(model, port, again[0])
    request.tag = tag
    model.on_request(port, request, 430)
    return model, flushed


def test_flushed_tag_quarantined_while_the_link_stays_up():
    model, flushed = _flushed_and_released(link_dropped=False)
    assert flushed.quarantine
    assert any("reused during quarantine" in text for text in model.errors)


def test_flushed_tag_free_after_a_link_down():
    model, flushed = _flushed_and_released(link_dropped=True)
    assert not getattr(flushed, "quarantine", False)
    assert not model.errors


def test_flushed_tag_counts_against_tag_limit_while_the_link_stays_up():
    model, _ = _flushed_and_released(link_dropped=False, tag=6, tag_limit=1)
    assert any("2 tags not free with tag_limit 1" in text for text in model.errors)


def test_void_tag_leaves_tag_limit_room_after_a_link_down():
    model, _ = _flushed_and_released(link_dropped=True, tag=6, tag_limit=1)
    assert not model.errors


def test_flushed_tags_count_in_tags_out_while_the_link_stays_up():
    model, clock, _, _ = _open_read()
    containment = model.containment
    port = 1
    containment.trigger(port, 100, "software")
    containment.observe_disable(port, 1, 104)
    model.on_r(3, ONES, 2, 1, 100 + GRACE + 6)
    clock["cycle"] = 300
    assert model.registers.read_value(port_register(port, TAGS_OUT), idle=True) == {1}

    # Once the link has been down the flushed tag is free
    model.registers.link_up[port] = False
    containment.observe_disable(port, 1, 310)
    assert model.registers.read_value(port_register(port, TAGS_OUT), idle=True) == 0


def test_error_message_record_kept_through_containment():
    model, clock = _model()
    containment = model.containment
    containment.irq_expected.append((50, 2, 1, 0x100, 0, None))
    containment.irq_expected.append((90, 2, 1, 0x100, 0, None))

    # The record of a message before the trigger must leave, one just after may be dropped
    containment.trigger(1, 80, "software")
    problems = containment.check_records([])
    assert len(problems) == 1 and "after cycle 50" in problems[0]


def test_link_down_in_an_episode_ends_timeout_quarantine():
    model, _, base, piece = _open_read()
    containment = model.containment
    port = 1
    piece.beats_sent = len(piece.beats)
    piece.answered_cycle = 3000
    model.port_models[port].tracker.retire(piece, 3000, True)
    containment.trigger(port, 3100, "software")
    containment.observe_disable(port, 1, 3104)
    model.registers.link_up[port] = False
    containment.observe_disable(port, 1, 3112)
    model.registers.link_up[port] = True
    containment.request_release(port, 3200)
    containment.observe_disable(port, 0, 3400)
    _, again = model.on_ar(ArRecord(4, base + 0x100, 0, 6, 1, False, cycle=3420))
    model.on_request(port, _request(model, port, again[0]), 3430)
    assert not model.errors


# Device writes whose AW waits through an episode
def _write_offered_through_episode(write_port=1):
    """A device write of `write_port` waits on AWVALID from cycle 50 while port 1 is
    contained at cycle 60, and RELEASE is written at cycle 80 with nothing to flush."""
    model, clock = _model()
    containment = model.containment
    for cycle in range(50, 60):
        containment.observe_dma_request("aw", write_port, 1, 0, cycle)
    containment.trigger(1, 60, "software")
    containment.observe_disable(1, 1, 64)
    containment.request_release(1, 80)
    return model, containment


def _hold_aw(containment, write_port, first, last):
    for cycle in range(first, last):
        containment.observe_dma_request("aw", write_port, 1, 0, cycle)
        containment.observe_disable(1, 1, cycle)


def test_release_waits_for_a_write_offered_on_aw():
    model, containment = _write_offered_through_episode()
    late = 80 + 3 * containment.walk_limit()
    _hold_aw(containment, 1, 60, late)
    assert not containment.release_allowed(1, late)
    assert not model.errors

    # Accepted, answered on B, and then the release must follow within a clean pass
    containment.observe_dma_request("aw", 1, 1, 1, late)
    containment.dma_done(1, late + 20)
    assert containment.release_allowed(1, late + 21)
    containment.observe_disable(1, 0, late + 30)
    assert not model.errors


def test_release_while_a_write_waits_on_aw_is_early():
    model, containment = _write_offered_through_episode()
    _hold_aw(containment, 1, 60, 200)
    containment.observe_disable(1, 0, 200)
    assert any("released before the release rule allows" in text for text in model.errors)


def test_release_not_judged_late_while_another_port_holds_aw():
    """Port 0's write holds AW, so a write of port 1 may wait behind it unseen. The time for
    the release counts from the cycle after AW moves."""
    model, containment = _write_offered_through_episode(write_port=0)
    late = 80 + 3 * containment.walk_limit()
    _hold_aw(containment, 0, 60, late)
    assert containment.release_allowed(1, late)
    assert not model.errors
    containment.observe_dma_request("aw", 0, 1, 1, late)
    for cycle in range(late + 1, late + containment.walk_limit() + 2):
        containment.observe_dma_request("aw", None, 0, 1, cycle)
        containment.observe_disable(1, 1, cycle)
    assert any("allowed, but not taken" in text for text in model.errors)
