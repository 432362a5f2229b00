"""The DMA master rules accept legal traffic and report each planted fault."""

from model.config import BuildConfig
from model.dma import GRANULE_RESET, GRANULE_SHIFT, WRITE_ORDER, WRITES_WAITING, DmaRules

SIZE = 6
INCR = 1


def rules(mode=GRANULE_RESET << GRANULE_SHIFT):
    problems = []
    state = {"mode": mode}
    checker = DmaRules(BuildConfig(), 32, lambda: state["mode"], problems.append, 64)
    return checker, problems, state


def read_id(port, slot):
    return (port << 5) | slot


def test_slots_reused_only_after_rlast():
    checker, problems, _ = rules()
    checker.on_ar(read_id(2, 0), 0x1000, 63, SIZE, INCR, 1)
    checker.on_ar(read_id(2, 1), 0x2000, 63, SIZE, INCR, 2)
    checker.on_r_last(read_id(2, 0), 80)
    checker.on_ar(read_id(2, 0), 0x3000, 7, SIZE, INCR, 81)
    assert not problems
    checker.on_ar(read_id(2, 1), 0x4000, 7, SIZE, INCR, 82)
    assert len(problems) == 1 and "slot 1 of port 2" in problems[0]


def test_rlast_without_read():
    checker, problems, _ = rules()
    checker.on_r_last(read_id(0, 3), 5)
    assert len(problems) == 1


def test_burst_shape():
    checker, problems, _ = rules()
    checker.on_ar(read_id(0, 0), 0xFC0, 1, SIZE, INCR, 1)
    checker.on_aw(0, 0x1000, 0, 5, INCR, 2)
    assert len(problems) == 2
    assert "crosses 4 KB" in problems[0] and "full bus width" in problems[1]


def test_write_id_and_depth():
    checker, problems, _ = rules()
    checker.on_aw(1, 0x1000, 0, SIZE, INCR, 1)
    assert len(problems) == 1 and "slot bits" in problems[0]
    problems.clear()
    for index in range(WRITES_WAITING):
        checker.on_aw(1 << 5, 0x2000 + 64 * (index % 64), 0, SIZE, INCR, 2 + index)
    assert not problems
    checker.on_aw(1 << 5, 0x2000, 0, SIZE, INCR, 600)
    assert len(problems) == 1 and "more than 512" in problems[0]
    checker.on_b(1 << 5, 601)
    checker.on_b(1 << 5, 602)
    checker.on_aw(1 << 5, 0x2000, 0, SIZE, INCR, 603)
    assert len(problems) == 1


def test_ordered_writes_follow_the_example():
    """The interface specification's example: data at 0x1_0000, the flag at 0x1_1000 after the
    data's B, then 0x1_0200 after the flag's B and 0x1_0240 straight behind it."""
    checker, problems, _ = rules(WRITE_ORDER | (GRANULE_RESET << GRANULE_SHIFT))
    checker.on_aw(0, 0x1_0000, 7, SIZE, INCR, 1)
    checker.on_b(0, 600)
    checker.on_aw(0, 0x1_1000, 0, SIZE, INCR, 601)
    checker.on_b(0, 1200)
    checker.on_aw(0, 0x1_0200, 0, SIZE, INCR, 1201)
    checker.on_aw(0, 0x1_0240, 0, SIZE, INCR, 1202)
    assert not problems and checker.ordered_checked == 1


def test_ordered_write_to_another_granule_while_waiting():
    checker, problems, _ = rules(WRITE_ORDER | (GRANULE_RESET << GRANULE_SHIFT))
    checker.on_aw(0, 0x1_0000, 7, SIZE, INCR, 1)
    checker.on_aw(0, 0x1_1000, 0, SIZE, INCR, 20)
    assert len(problems) == 1 and "granule" in problems[0]


def test_ordered_write_after_granule_change():
    checker, problems, state = rules(WRITE_ORDER | (GRANULE_RESET << GRANULE_SHIFT))
    checker.on_aw(0, 0x1_0000, 0, SIZE, INCR, 1)
    state["mode"] = WRITE_ORDER | (6 << GRANULE_SHIFT)
    checker.on_aw(0, 0x1_0040, 0, SIZE, INCR, 2)
    assert len(problems) == 1 and "GRANULE changed" in problems[0]


def test_mode_off_allows_any_granule():
    checker, problems, _ = rules()
    checker.on_aw(0, 0x1_0000, 7, SIZE, INCR, 1)
    checker.on_aw(0, 0x3_1000, 7, SIZE, INCR, 9)
    assert not problems and checker.ordered_checked == 0
