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
    bench.send(1, mwr(0x0A, [sorted(wrap.sequence)]))
    bench.b(2)
    fixed = bench.burst(1, 0x4000 + 0x100, 3, size=3, kind=BURST_FIXED, awid=3)
    bench.send(1, mwr(0x0A, [fixed.sequence[0:8], fixed.sequence[8:16], fixed.sequence[16:]]))
    bench.b(3)
    bench.burst(1, 0x5000, 2, strobes=lambda index: 0, awid=4)
    bench.b(4)
    assert not bench.model.errors
    split_at_wrap = bench.burst(1, 0x6000 + 0x0C0, 4, kind=BURST_WRAP, awid=5)
    top = [pair for pair in split_at_wrap.sequence if pair[0] >= 0x2_0000_60C0]
    bottom = [pair for pair in split_at_wrap.sequence if pair[0] < 0x2_0000_60C0]
    bench.send(1, mwr(0x0A, [top, bottom]))
    bench.b(5)
    assert not bench.model.errors
    every_dw = bench.burst(1, 0x7000, 1, awid=6)
    bench.send(1, mwr(0x0A, [every_dw.sequence[index:index + 4] for index in range(0, 64, 4)]))
    bench.b(6)
    assert any("allow 1 to 1" in line for line in bench.model.errors)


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
