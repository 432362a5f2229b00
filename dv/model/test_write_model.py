"""Checks of the write model on its own: legal TLP streams pass, and each planted fault is
reported. The TLPs are built here with cocotbext-pcie, not by the model."""

import random

import pytest
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from model import BuildConfig, TclModel
from model.config import Window
from model.frontend import ArRecord, BURST_FIXED, BURST_INCR, BURST_WRAP
from model.writes import AwRecord, minimum_tlps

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
        self.cycle = 10

    def tick(self):
        self.cycle += 1
        return self.cycle

    def burst(self, port, offset, beats, size=6, kind=BURST_INCR, strobes=None, awid=1, seed=0):
        rng = random.Random(seed)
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


def mwr(requester, runs):
    """One MWr per run of (address, byte) pairs, byte enables from the pairs present."""
    tlps = []
    for run in runs:
        first = run[0][0] & ~3
        last = run[-1][0] | 3
        data = bytearray(last - first + 1)
        enabled = set()
        for address, value in run:
            data[address - first] = value
            enabled.add(address)
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_WRITE if first >> 32 == 0 else TlpType.MEM_WRITE_64
        tlp.requester_id = PcieId.from_int(requester)
        tlp.address = first
        tlp.length = len(data) // 4

        def enables(dw):
            return sum(1 << lane for lane in range(4) if first + 4 * dw + lane in enabled)

        tlp.first_be = enables(0)
        tlp.last_be = enables(tlp.length - 1) if tlp.length > 1 else 0
        tlp.data = bytes(data)
        tlps.append(tlp)
    return tlps


def split(sequence, sizes):
    runs = []
    index = 0
    for size in sizes:
        runs.append(sequence[index:index + size])
        index += size
    return runs


def test_minimum_counts():
    assert minimum_tlps(list(range(4096)), 128) == 32
    assert minimum_tlps(list(range(0, 4096, 8)), 512) == 512
    assert minimum_tlps([0, 2, 4, 5, 6, 7, 9], 128) == 2
    assert minimum_tlps([4, 6, 8, 9, 10, 11], 128) == 2
    assert minimum_tlps(list(range(120, 136)), 128) == 2


def test_full_burst_at_mps_blocks_passes():
    bench = Bench(mps_code=0)
    burst = bench.burst(0, 0x1040, 4)
    sequence = burst.sequence
    bench.send(0, mwr(0x02, split(sequence, (64, 128, 64))))
    bench.b()
    assert not bench.model.errors
    assert not bench.model.writes.check_idle()


@pytest.mark.parametrize("fault", ["none", "swap", "data", "extra_split", "mps_cross",
                                   "be_holes"])
def test_planted_faults_are_reported(fault):
    bench = Bench(mps_code=0)
    burst = bench.burst(0, 0x2000, 4, strobes=lambda index: FULL & ~(1 << (3 * index)))
    runs = []
    current = []
    for address, value in burst.sequence:
        if current and (address != current[-1][0] + 1 or address % 128 == 0):
            runs.append(current)
            current = []
        current.append((address, value))
    runs.append(current)
    tlps = mwr(0x02, runs)
    if fault == "swap":
        tlps[0], tlps[1] = tlps[1], tlps[0]
    elif fault == "data":
        data = bytearray(tlps[0].data)
        data[5] ^= 1
        tlps[0].data = bytes(data)
    elif fault == "extra_split":
        run = runs[-1]
        tlps = tlps[:-1] + mwr(0x02, [run[:4], run[4:]])
    elif fault == "mps_cross":
        tlps = tlps[:1] + mwr(0x02, [runs[1] + runs[2]]) + tlps[3:]
    elif fault == "be_holes":
        tlps = mwr(0x02, [[pair for run in runs for pair in run][:200]]) + \
            mwr(0x02, [[pair for run in runs for pair in run][200:]])
    bench.send(0, tlps)
    bench.b()
    bench.model.errors.extend(bench.model.writes.check_idle())
    if fault == "none":
        assert not bench.model.errors
    else:
        assert bench.model.errors, f"{fault} went unreported"


def test_wrap_fixed_and_zero_strobes():
    bench = Bench(mps_code=2)
    wrap = bench.burst(1, 0x3000 + 0x0C0, 4, kind=BURST_WRAP, awid=2)
    runs = [wrap.sequence[:64], wrap.sequence[64:]]
    bench.send(1, mwr(0x0A, runs))
    bench.b(2)
    fixed = bench.burst(1, 0x4000 + 0x100, 3, size=3, kind=BURST_FIXED, awid=3)
    bench.send(1, mwr(0x0A, [fixed.sequence[0:8], fixed.sequence[8:16], fixed.sequence[16:]]))
    bench.b(3)
    bench.burst(1, 0x5000, 2, strobes=lambda index: 0, awid=4)
    bench.b(4)
    assert not bench.model.errors
    merged = bench.burst(1, 0x6000 + 0x0C0, 4, kind=BURST_WRAP, awid=5)
    bench.send(1, mwr(0x0A, [sorted(merged.sequence)]))
    bench.b(5)
    assert bench.model.errors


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
    bench.send(0, mwr(0x02, [first.sequence]))
    bench.b(7, resp=2)
    assert any("BRESP 2 expected 0" in line for line in bench.model.errors)
