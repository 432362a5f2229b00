"""Checks of the write model on its own: legal TLP streams pass, and each planted fault is
reported. The TLPs are built here with cocotbext-pcie, not by the model."""

import random

import pytest
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from model import BuildConfig, TclModel
from model.config import Window
from model.frontend import ArRecord, BURST_FIXED, BURST_INCR, BURST_WRAP
from model.writes import AwRecord

BEAT = 64
FULL = (1 << BEAT) - 1


class Bench:
    def __init__(self, mps_code=0):
        self.model = TclModel(BuildConfig())
        for port, settings in enumerate(self.model.ports):
            base = (port + 1) << 32
            low = 0x4000_0000 + (port << 24)
            settings.windows = [Window(True, base, base + (1 << 32) - 1),
                                Window(True, low, low + 0xFF_FFFF)]
            settings.requester_id = 2 | port << 3
            settings.max_payload = mps_code
        # Port 0 also takes the addresses of the specification's examples
        self.model.ports[0].windows[1] = Window(True, 0x1000_0000, 0x3FFF_FFFF)
        self.model.ports[3].windows[1] = Window(True, 0x4300_0000, 0x5FFF_FFFF)
        self.cycle = 10

    def tick(self):
        self.cycle += 1
        return self.cycle

    def burst(self, port, offset, beats, size=6, kind=BURST_INCR, strobes=None, awid=1, seed=0,
              address=None):
        rng = random.Random(seed)
        if address is None:
            address = self.model.ports[port].windows[0].base + offset
        aw = AwRecord(awid, address, beats - 1, size, kind, self.tick())
        burst = self.model.writes.on_aw(aw)
        for index, (lo, hi) in enumerate(burst.beats):
            lanes = sum(1 << (byte % BEAT) for byte in range(lo, hi + 1))
            strobe = lanes if strobes is None else strobes(index) & lanes
            self.model.writes.on_w(rng.getrandbits(8 * BEAT), strobe, index == beats - 1,
                                   self.tick())
        return burst

    def send(self, port, tlps):
        for tlp in tlps:
            self.model.writes.claim_tx(port, tlp, self.tick())

    def b(self, awid=1, resp=0):
        self.model.writes.on_b(awid, resp, self.tick())


def mwr(requester, shape, enabled):
    """One MWr of the given shape, carrying the strobed bytes and zero elsewhere."""
    address, length, first_be, last_be = shape
    data = bytearray(4 * length)
    for offset in range(4 * length):
        mask = first_be if offset < 4 else (last_be if offset >= 4 * (length - 1) else 0xF)
        if mask >> (offset % 4) & 1:
            data[offset] = enabled[address + offset]
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE if address >> 32 == 0 else TlpType.MEM_WRITE_64
    tlp.requester_id = PcieId.from_int(requester)
    tlp.address = address
    tlp.length = length
    tlp.first_be = first_be
    tlp.last_be = last_be
    tlp.data = bytes(data)
    return tlp


def legal(burst, requester):
    return [mwr(requester, shape, enabled) for shape, enabled in burst.expected]


def strobe_bytes(*groups):
    mask = 0
    for group in groups:
        for byte in group:
            mask |= 1 << byte
    return lambda index: mask


SPEC_EXAMPLES = [
    (0x1000_0040, 3, 6, BURST_INCR, None,
     [(0x1000_0040, 16, 0xF, 0xF), (0x1000_0080, 32, 0xF, 0xF), (0x1000_0100, 16, 0xF, 0xF)]),
    (0x2000_0002, 0, 6, BURST_INCR, None, [(0x2000_0000, 16, 0b1100, 0xF)]),
    (0x3000_0000, 0, 6, BURST_INCR, strobe_bytes((0, 1, 6, 7)),
     [(0x3000_0000, 2, 0b0011, 0b1100)]),
    (0x3000_0000, 0, 6, BURST_INCR, strobe_bytes((4, 5, 8, 9)),
     [(0x3000_0004, 1, 0b0011, 0), (0x3000_0008, 1, 0b0011, 0)]),
    (0x3000_0000, 0, 6, BURST_INCR, strobe_bytes(range(6), range(8, 64)),
     [(0x3000_0000, 2, 0xF, 0b0011), (0x3000_0008, 14, 0xF, 0xF)]),
    (0x3000_0000, 0, 6, BURST_INCR, strobe_bytes((0, 2), range(4, 12)),
     [(0x3000_0000, 1, 0b0101, 0), (0x3000_0004, 2, 0xF, 0xF)]),
    (0x3000_0000, 0, 6, BURST_INCR, strobe_bytes(range(1, 21), range(22, 64)),
     [(0x3000_0000, 6, 0b1110, 0b0001), (0x3000_0014, 11, 0b1100, 0xF)]),
    (0x4300_0028, 15, 3, BURST_WRAP, None,
     [(0x4300_0028, 22, 0xF, 0xF), (0x4300_0000, 10, 0xF, 0xF)]),
    (0x5000_0102, 3, 1, BURST_FIXED, None, [(0x5000_0100, 1, 0b1100, 0)] * 4),
]


@pytest.mark.parametrize("example", range(len(SPEC_EXAMPLES)))
def test_specification_examples(example):
    """The cut of each example in the interface specification, MPS 128 on a 512-bit build."""
    address, length, size, kind, strobes, want = SPEC_EXAMPLES[example]
    bench = Bench(mps_code=0)
    port = 0 if address < 0x4000_0000 else 3
    burst = bench.burst(port, 0, length + 1, size=size, kind=kind, strobes=strobes,
                        address=address)
    assert [shape for shape, _ in burst.expected] == want
    bench.send(port, legal(burst, bench.model.ports[port].requester_id))
    bench.b()
    assert not bench.model.errors, bench.model.errors
    assert not bench.model.writes.check_idle()


@pytest.mark.parametrize("fault", ["none", "swap", "data", "extra_split", "mps_cross",
                                   "dirty_disabled_byte", "missing"])
def test_planted_faults_are_reported(fault):
    bench = Bench(mps_code=0)
    burst = bench.burst(0, 0x2000, 4, strobes=lambda index: FULL & ~(1 << (3 * index)))
    tlps = legal(burst, 0x02)
    if fault == "swap":
        tlps[0], tlps[1] = tlps[1], tlps[0]
    elif fault == "data":
        data = bytearray(tlps[0].data)
        data[5] ^= 1
        tlps[0].data = bytes(data)
    elif fault == "extra_split":
        (address, length, first_be, last_be), enabled = burst.expected[-1]
        tlps[-1:] = [mwr(0x02, (address, 1, first_be, 0), enabled),
                     mwr(0x02, (address + 4, length - 1, 0xF, last_be), enabled)]
    elif fault == "mps_cross":
        (address, length, first_be, _), enabled = burst.expected[1]
        (_, length_next, _, last_be), _ = burst.expected[2]
        tlps[1:3] = [mwr(0x02, (address, length + length_next, first_be, last_be), enabled)]
    elif fault == "dirty_disabled_byte":
        data = bytearray(tlps[0].data)
        data[0] = 0x5A
        tlps[0].data = bytes(data)
    elif fault == "missing":
        tlps = tlps[:-1]
    bench.send(0, tlps)
    bench.b()
    bench.model.errors.extend(bench.model.writes.check_idle())
    if fault == "none":
        assert not bench.model.errors
    else:
        assert bench.model.errors, f"{fault} went unreported"


def test_early_tlps_wait_for_the_last_beat():
    bench = Bench(mps_code=2)
    model = bench.model
    address = model.ports[1].windows[0].base + 0x9000
    burst = model.writes.on_aw(AwRecord(4, address, 1, 6, BURST_INCR, bench.tick()))
    model.writes.on_w(0, FULL, 0, bench.tick())
    model.writes.on_w(0, FULL, 1, bench.tick())
    bench.b(4)
    bench.send(1, legal(burst, 0x0A))
    assert not model.errors and not model.writes.check_idle()
    zero = bench.burst(1, 0xA000, 2, strobes=lambda index: 0, awid=5)
    assert zero.expected == [] and zero.sent_all()
    bench.b(5)
    assert not model.errors


def test_read_after_b_must_not_pass():
    bench = Bench()
    burst = bench.burst(2, 0x7000, 1, awid=1)
    bench.b(1)
    model = bench.model
    ar = ArRecord(6, burst.aw.addr, 0, 6, BURST_INCR, False, bench.tick())
    model.on_ar(ar)
    piece = model.port_models[2].expected[0]
    request = Tlp()
    request.fmt_type = TlpType.MEM_READ_64
    request.requester_id = PcieId.from_int(model.ports[2].requester_id)
    request.address = piece.address
    request.length = piece.length
    request.first_be = piece.first_be
    request.last_be = piece.last_be
    request.tag = 3
    cycle = bench.tick()
    model.on_request(2, request, cycle)
    model.ordering.on_tx(2, request, cycle, ar.cycle)
    assert any("passed the posted write" in line for line in model.errors)


def test_b_order_and_early_b():
    bench = Bench()
    first = bench.burst(0, 0x8000, 2, awid=7)
    bench.burst(0, 0x9000, 1, awid=7)
    bench.b(7)
    assert not bench.model.errors
    bench.send(0, legal(first, 0x02))
    bench.b(7, resp=2)
    assert any("BRESP 2 expected 0" in line for line in bench.model.errors)


def _config_request(model, port, piece_or_burst, write, tag, data=b"\0\0\0\0"):
    target = piece_or_burst.target
    request = Tlp()
    request.fmt_type = {(False, "cfg0"): TlpType.CFG_READ_0, (False, "cfg1"): TlpType.CFG_READ_1,
                        (True, "cfg0"): TlpType.CFG_WRITE_0,
                        (True, "cfg1"): TlpType.CFG_WRITE_1}[(write, piece_or_burst.kind)]
    request.requester_id = PcieId.from_int(model.ports[port].requester_id)
    request.completer_id = PcieId(target.bus, target.device, target.function)
    request.address = target.register & 0xFFC
    request.length = 1
    request.first_be = piece_or_burst.first_be
    request.tag = tag
    if write:
        request.data = data
    return request


def _crs_completion(model, port, request, status):
    from cocotbext.pcie.core.tlp import CplStatus
    cpl = Tlp.create_completion_for_tlp(request, PcieId(0, 0, 0), False, CplStatus(status))
    cpl.byte_count = 4
    return cpl


@pytest.mark.parametrize("write", [False, True])
@pytest.mark.parametrize("statuses", [(2, 0), (2, 2)])
def test_crs_reissue(write, statuses):
    """LIMIT 1: a CRS, one re-issue after the delay, then SC succeeds, and a second CRS ends
    the request as a UR would."""
    from cocotbext.pcie.core.tlp import CplStatus
    bench = Bench()
    model = bench.model
    model.crs.built = True
    model.block.ecam_enable = True
    model.block.ecam_base = 0x8000_0000_0000
    settings = model.ports[0]
    settings.secondary_bus, settings.subordinate_bus = 0x10, 0x1F
    settings.crs_retry_delay, settings.crs_retry_limit = 2, 1
    address = 0x8000_0000_0000 | (0x10 << 20) | 0x10
    if write:
        model.writes.on_aw(AwRecord(1, address, 0, 2, BURST_INCR, bench.tick()))
        model.writes.on_w(0x1234_5678 << 128, 0xF << 16, 1, bench.tick())
        item = model.writes.config[0][0]
        data = (0x1234_5678).to_bytes(4, "little")
    else:
        model.on_ar(ArRecord(1, address, 0, 2, BURST_INCR, False, bench.tick()))
        item = model.port_models[0].expected[0]
        data = b""
    period = settings.tick_period(model.build)
    for attempt, status in enumerate(statuses):
        request = _config_request(model, 0, item, write, 5, data)
        cycle = bench.tick()
        if write or attempt:
            model.writes.claim_tx(0, request, cycle)
        else:
            model.on_request(0, request, cycle)
        if status == 0 and not write:
            cpl = Tlp.create_completion_data_for_tlp(request, PcieId(0, 0, 0))
            cpl.set_data(b"\1\2\3\4")
            cpl.byte_count = 4
        else:
            cpl = Tlp.create_completion_for_tlp(request, PcieId(0, 0, 0), False,
                                                CplStatus(status))
            cpl.byte_count = 4
        model.on_completion(0, cpl, bench.tick())
        bench.cycle += 2 * period
    assert not model.errors, model.errors
    assert model.registers.counters[0]["crs"] == statuses.count(2)
    failed = statuses[-1] == 2
    if write:
        assert item.state == "answered" and item.resp == (2 if failed else 0)
    else:
        assert item.outcome == ("all_ones" if failed else "data")
