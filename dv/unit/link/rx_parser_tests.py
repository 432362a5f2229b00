"""tcl_rx_parser with random and malformed TLPs built by cocotbext-pcie."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from bench_util import pulse_reset, start_clock
from link_model import (FC_COMPLETION, FC_NONPOSTED, FC_POSTED, CreditModel, data_credits,
                        hdr_to_int)
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpAttr, TlpTc, TlpType
from cocotbext.pcie.core.utils import PcieId

OURS = 0x0100


def random_cpl(rng, requester_id, with_data=True, length=None):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA if with_data else TlpType.CPL
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.completer_id = PcieId.from_int(rng.randrange(65536))
    tlp.tag = rng.randrange(1024)
    tlp.tc = TlpTc(rng.randrange(8))
    tlp.attr = TlpAttr(rng.randrange(8))
    tlp.ep = rng.random() < 0.1
    tlp.bcm = rng.random() < 0.1
    tlp.lower_address = rng.randrange(128)
    tlp.byte_count = rng.randrange(4096)
    if with_data:
        tlp.status = CplStatus.SC
        if length is None:
            length = rng.choice((1, 2, 15, 16, 17, 32, rng.randrange(1, 129), rng.randrange(1, 40)))
        tlp.data = bytearray(rng.getrandbits(8) for _ in range(4 * length))
        tlp.length = length % 1024
    else:
        tlp.status = rng.choice(list(CplStatus))
        tlp.length = rng.randrange(1024)
    return tlp


def random_request(rng):
    tlp = Tlp()
    tlp.fmt_type = rng.choice((TlpType.MEM_WRITE, TlpType.MEM_WRITE_64, TlpType.MEM_READ,
                               TlpType.MEM_READ_64, TlpType.IO_READ, TlpType.IO_WRITE,
                               TlpType.CFG_WRITE_0, TlpType.FETCH_ADD, TlpType.CAS,
                               TlpType.MEM_READ_LOCKED))
    tlp.requester_id = PcieId.from_int(rng.randrange(65536))
    tlp.tag = rng.randrange(256)
    address = rng.randrange(1 << 30) << 2
    if tlp.fmt_type in (TlpType.MEM_WRITE_64, TlpType.MEM_READ_64):
        address |= 1 << 36
    if tlp.has_data():
        length = rng.choice((1, 2, 16, rng.randrange(1, 65)))
        tlp.set_addr_be_data(address, bytes(rng.getrandbits(8) for _ in range(4 * length)))
        tlp.ep = rng.random() < 0.1
    else:
        tlp.set_addr_be(address, 4 * rng.randrange(1, 64))
    return tlp


def message(rng, with_data):
    """Message header by hand, because the Tlp class packs no message header."""
    length = rng.randrange(1, 20) if with_data else 0
    routing = rng.choice((0, 4, rng.randrange(6)))
    dw0 = ((0b011 if with_data else 0b001) << 29) | ((0b10000 | routing) << 24) | length
    code = rng.choice((0x20, 0x23, 0x24, 0x27, 0x30, 0x31, 0x33, 0x7F, 0x7E, 0x19))
    dw1 = (rng.randrange(65536) << 16) | rng.randrange(256) << 8 | code
    payload = [rng.getrandbits(32) for _ in range(length)]
    return dw0 | dw1 << 32, payload


def payload_dws(tlp):
    data = bytes(tlp.data)
    return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(len(data) // 4)]


def pack_beats(hdr, dws, beat_dws, split=None):
    """Beats with payload from DW lane 0; split moves the beat boundary to corrupt a middle beat."""
    if not dws:
        return [(hdr, 0, 1, 1, 0)]
    sizes = []
    left = len(dws)
    while left:
        take = min(left, beat_dws)
        if split is not None and len(sizes) == split and take == beat_dws and left > beat_dws:
            take = beat_dws - 1
        sizes.append(take)
        left -= take
    beats = []
    index = 0
    for number, size in enumerate(sizes):
        value = 0
        for lane in range(size):
            value |= dws[index + lane] << (32 * lane)
        index += size
        beats.append((hdr, value, int(number == 0), int(number == len(sizes) - 1), size))
    return beats


def expected_header(tlp):
    return dict(with_data=int(tlp.has_data()), locked=int(tlp.type == 0x0B), tc=int(tlp.tc),
                attr=int(tlp.attr), ep=int(tlp.ep), length=tlp.length & 0x3FF,
                completer_id=int(tlp.completer_id), status=int(tlp.status), bcm=int(tlp.bcm),
                byte_count=tlp.byte_count or 4096, requester_id=int(tlp.requester_id),
                tag=tlp.tag, lower_addr=tlp.lower_address)


def sop_shape_bad(with_data, length, beats, beat_dws):
    first = beats[0]
    if not with_data:
        return not first[3] or first[4] != 0
    if length <= beat_dws:
        return not first[3] or first[4] != length
    return first[3] or first[4] != beat_dws


def build_case(rng, beat_dws):
    """One TLP on the wire and what the parser must do with it."""
    roll = rng.random()
    split = None
    extra = 0
    if roll < 0.40:
        tlp = random_cpl(rng, OURS)
    elif roll < 0.50:
        tlp = random_cpl(rng, OURS, with_data=False)
    elif roll < 0.58:
        tlp = random_cpl(rng, rng.randrange(65536), with_data=rng.random() < 0.7)
    elif roll < 0.73:
        tlp = random_request(rng)
    elif roll < 0.78:
        hdr, dws = message(rng, rng.random() < 0.5)
        return judge_request(hdr, dws, pack_beats(hdr, dws, beat_dws), beat_dws)
    elif roll < 0.81:
        # Unknown type, and a TLP prefix
        dw0 = rng.choice(((0b000 << 29) | (0b00011 << 24), (0b100 << 29) | (0b10000 << 24)))
        return dict(beats=pack_beats(dw0 | 1, [], beat_dws), take=None, release=None, malformed=1,
                    peer=0, dropped=0, poisoned=0, forward=None, posted=None, np=None)
    else:
        # Malformed completions
        tlp = random_cpl(rng, OURS if rng.random() < 0.8 else 0x0200, length=rng.choice(
            (rng.randrange(1, 16), rng.randrange(17, 80), 40)))
        fault = rng.choice(("short", "long", "fourdw", "locked", "nodata_payload", "middle"))
        if fault == "short":
            extra = -rng.randrange(1, tlp.length) if tlp.length > 1 else 1
        elif fault == "long":
            extra = rng.randrange(1, 20)
        elif fault == "fourdw":
            tlp.fmt_type = TlpType.CPL_DATA
        elif fault == "locked":
            tlp.fmt_type = TlpType.CPL_LOCKED_DATA
        elif fault == "nodata_payload":
            tlp.fmt_type = TlpType.CPL
        else:
            split = 1 if tlp.length > 2 * beat_dws else 0
        if fault == "fourdw":
            hdr = hdr_to_int(tlp.pack_header()) | 1 << 29
        else:
            hdr = hdr_to_int(tlp.pack_header())
        dws = payload_dws(tlp)
        if extra > 0:
            dws += [rng.getrandbits(32) for _ in range(extra)]
        elif extra < 0:
            dws = dws[:len(dws) + extra]
        beats = pack_beats(hdr, dws, beat_dws, split)
        return judge(tlp, beats, fourdw=fault == "fourdw", payload=len(dws), beat_dws=beat_dws)

    if tlp.fmt_type in (TlpType.CPL, TlpType.CPL_DATA):
        hdr = hdr_to_int(tlp.pack_header())
        beats = pack_beats(hdr, payload_dws(tlp) if tlp.has_data() else [], beat_dws)
        return judge(tlp, beats, fourdw=False,
                     payload=len(tlp.data) // 4 if tlp.has_data() else 0, beat_dws=beat_dws)
    hdr = hdr_to_int(tlp.pack_header())
    dws = payload_dws(tlp) if tlp.has_data() else []
    return judge_request(hdr, dws, pack_beats(hdr, dws, beat_dws), beat_dws)


def faulty_request(rng, beat_dws):
    """A request with data whose payload ends early or late, or whose middle beat is short, so
    the parser only finds the fault after sop."""
    tlp = Tlp()
    tlp.fmt_type = rng.choice((TlpType.FETCH_ADD, TlpType.CAS, TlpType.MEM_WRITE_64))
    tlp.requester_id = PcieId.from_int(rng.randrange(65536))
    tlp.tag = rng.randrange(256)
    fault = rng.choice(("short", "long", "middle"))
    if fault == "middle":
        length = rng.randrange(2 * beat_dws + 1, 3 * beat_dws)
    else:
        length = rng.randrange(beat_dws + 2, 3 * beat_dws)
    address = (rng.randrange(1 << 20) << 12) | 1 << 36
    tlp.set_addr_be_data(address, bytes(rng.getrandbits(8) for _ in range(4 * length)))
    hdr = hdr_to_int(tlp.pack_header())
    dws = payload_dws(tlp)
    split = None
    if fault == "short":
        dws = dws[:-rng.randrange(1, length - beat_dws)]
    elif fault == "long":
        dws += [rng.getrandbits(32) for _ in range(rng.randrange(1, 20))]
    else:
        split = 1
    return judge_request(hdr, dws, pack_beats(hdr, dws, beat_dws, split), beat_dws)

MPS_CODE = 2
MAIN_COUNTS = ("forwarded", "malformed", "peer", "dropped", "posted", "np")
IB_MEM_WRITE, IB_MEM_READ, IB_MSG_INTX, IB_MSG_ERR, IB_UNSUPPORTED = 0, 1, 2, 3, 4


def judge_request(hdr, dws, beats, beat_dws, mps_code=MPS_CODE):
    """The parser's duty for a request or message, from the receive rules of the contract."""
    dw0 = hdr & 0xFFFFFFFF
    dw1 = (hdr >> 32) & 0xFFFFFFFF
    address = (hdr >> 96) & 0xFFFFFFFF if (dw0 >> 29) & 1 else (hdr >> 64) & 0xFFFFFFFF
    fmt = dw0 >> 29
    kind = (dw0 >> 24) & 0x1F
    has_data = bool(fmt & 2)
    length = (dw0 & 0x3FF) or 1024
    credits = data_credits(has_data, dw0 & 0x3FF)
    first_be = dw1 & 0xF
    last_be = (dw1 >> 4) & 0xF
    code = dw1 & 0xFF
    memory = kind == 0
    message = kind >> 3 == 0b10
    posted = (memory and has_data) or message
    fc_class = FC_POSTED if posted else FC_NONPOSTED
    shape_bad = sop_shape_bad(has_data, length, beats, beat_dws)
    bad = shape_bad
    if memory:
        if length == 1:
            bad |= last_be != 0
        else:
            bad |= first_be == 0 or last_be == 0
            if length > 2 or (address >> 2) & 1:
                bad |= first_be not in (0xF, 0xE, 0xC, 0x8) or last_be not in (0xF, 0x7, 0x3, 0x1)
        bad |= ((address >> 2) & 0x3FF) + length > 1024
        bad |= has_data and length > (32 << mps_code)
    if kind in (0b00010, 0b00100, 0b00101):
        bad |= bool(fmt & 1) or length != 1 or last_be != 0
    case = dict(beats=beats, take=(fc_class, credits), release=None, malformed=0, peer=0,
                dropped=0, poisoned=0, forward=None, posted=None, np=None)
    if bad:
        case["malformed"] = 1
        case["release"] = (fc_class, credits)
        return case
    late_bad = has_data and (len(dws) != length or
                             any(beat[4] != beat_dws for beat in beats[:-1]))
    if not posted:
        supported = memory
        case["dropped"] = int(not supported)
        if late_bad:
            case["malformed"] = 1
            case["release"] = (fc_class, credits)
        else:
            case["np"] = dict(hdr=hdr, kind=IB_MEM_READ if supported else IB_UNSUPPORTED)
        return case
    intx = message and not has_data and kind & 7 == 0b100 and code >> 3 == 0b00100
    err = message and not has_data and kind & 7 == 0 and code in (0x30, 0x31, 0x33)
    if memory and (dw0 >> 14) & 1:
        case["poisoned"] = 1
        case["release"] = (fc_class, credits)
        return case
    if not (memory or intx or err):
        case["dropped"] = int(code != 0x7F)
        case["release"] = (fc_class, credits)
        return case
    pushed = []
    received = 0
    for beat in beats:
        if beat[4] and received < length:
            pushed.append(beat[1])
        received += beat[4]
    kind_code = IB_MEM_WRITE if memory else IB_MSG_INTX if intx else IB_MSG_ERR
    case["malformed"] = int(late_bad)
    case["posted"] = dict(hdr=hdr, kind=kind_code, drop=int(late_bad), data=pushed)
    return case


def judge(tlp, beats, fourdw, payload, beat_dws):
    """The parser's duty for a completion, from the contract's malformed rules."""
    with_data = tlp.has_data()
    length = tlp.length or 1024
    fc_credits = data_credits(with_data, tlp.length & 0x3FF)
    header_bad = fourdw or tlp.type == 0x0B or sop_shape_bad(with_data, length, beats, beat_dws)
    ours = int(tlp.requester_id) == OURS
    case = dict(beats=beats, take=(FC_COMPLETION, fc_credits), release=None, malformed=0,
                peer=0, dropped=0, poisoned=0, forward=None, posted=None, np=None)
    if header_bad:
        case["malformed"] = 1
        return case
    late_bad = with_data and (payload != length or
                              any(beat[4] != beat_dws for beat in beats[:-1]))
    if not ours:
        # Completions for other requester IDs go whole to the peer router
        case["peer"] = 1
        case["malformed"] = int(late_bad)
        return case
    case["forward"] = dict(header=expected_header(tlp), late_bad=int(late_bad))
    case["malformed"] = int(late_bad)
    return case


class RxBench:
    def __init__(self, top, rng, name="u_rx_parser", beat_dws=16):
        self.top = top
        self.dut = getattr(top, name)
        self.beat_dws = beat_dws
        self.rng = rng
        self.cases = deque()
        self.current = None
        self.offered = False
        self.beat_index = 0
        self.expected_beats = deque()
        self.expected_events = []
        self.events = []
        self.gap = 0.2
        self.cpl_ready_rate = 0.7
        self.counts = dict(forwarded=0, malformed=0, peer=0, dropped=0, posted=0, np=0)
        self.expected_posted = deque()
        self.expected_data = deque()
        self.expected_np = deque()
        self.posted_pushed = 0
        self.posted_added = 0
        self.since_reset = 0
        self.gap_expected = False

    def idle(self):
        dut = self.dut
        dut.requester_id_i.value = OURS
        dut.max_payload_i.value = MPS_CODE
        dut.contained_i.value = 0
        dut.posted_room_i.value = 1
        dut.np_room_i.value = 1
        dut.rx_valid_i.value = 0
        dut.rx_hdr_i.value = 0
        dut.rx_data_i.value = 0
        dut.rx_sop_i.value = 0
        dut.rx_eop_i.value = 0
        dut.rx_dw_count_i.value = 0
        dut.cpl_ready_i.value = 0
        dut.event_asks_i.value = 0
        dut.pair_doubt_i.value = 0
        dut.peer_hit_i.value = 0
        dut.peer_np_ready_i.value = 1

    async def reset(self):
        self.idle()
        await pulse_reset(self.top)
        self.cases.clear()
        self.current = None
        self.offered = False
        self.expected_beats.clear()
        self.expected_events.clear()
        self.events.clear()
        self.expected_posted.clear()
        self.expected_data.clear()
        self.expected_np.clear()
        self.posted_pushed = 0
        self.posted_added = 0
        self.since_reset = 0

    def add(self, case):
        self.cases.append(case)
        # A completion carries the number of posted requests received before it
        posted_before = self.posted_added % 65536
        for key in ("take", "release"):
            if case[key] is not None:
                self.expected_events.append((key, *case[key]))
        for key in ("malformed", "peer", "dropped", "poisoned"):
            if case[key]:
                self.expected_events.append((key,))
                self.counts[key] = self.counts.get(key, 0) + 1
        if case["posted"] is not None:
            self.counts["posted"] += 1
            self.posted_added += 1
            self.expected_posted.append(case["posted"])
            self.expected_data.extend(case["posted"]["data"])
        if case["np"] is not None:
            self.counts["np"] += 1
            self.expected_np.append(case["np"])
        if case["forward"] is not None:
            self.counts["forwarded"] += 1
            for index, beat in enumerate(case["beats"]):
                last = index == len(case["beats"]) - 1
                self.expected_beats.append(
                    (beat, case["forward"]["header"] if index == 0 else None,
                     case["forward"]["late_bad"] if last else 0, posted_before))

    def drive(self):
        dut, rng = self.dut, self.rng
        if self.current is None and self.cases:
            self.current = self.cases.popleft()
            self.beat_index = 0
        # A beat once offered stays until taken
        if self.current is not None and (self.offered or rng.random() >= self.gap):
            self.offered = True
            hdr, data, sop, eop, dw_count = self.current["beats"][self.beat_index]
            dut.rx_valid_i.value = 1
            dut.rx_hdr_i.value = hdr
            dut.rx_data_i.value = data
            dut.rx_sop_i.value = sop
            dut.rx_eop_i.value = eop
            dut.rx_dw_count_i.value = dw_count
        else:
            self.offered = False
            dut.rx_valid_i.value = 0
        dut.cpl_ready_i.value = int(rng.random() < self.cpl_ready_rate)

    def check(self):
        dut = self.dut
        if int(dut.rx_valid_i.value):
            if not int(dut.rx_ready_o.value) and self.since_reset > 2 and \
                    not self.gap_expected:
                # Only a completion that cannot leave may hold the stream
                assert int(dut.cpl_valid_o.value), "receive stream held with room everywhere"
            if int(dut.rx_ready_o.value):
                self.offered = False
                self.beat_index += 1
                if self.beat_index == len(self.current["beats"]):
                    self.current = None

        if int(dut.cpl_valid_o.value) and int(dut.cpl_ready_i.value):
            assert self.expected_beats, "completion beat the model does not expect"
            beat, header, late_bad, posted_before = self.expected_beats.popleft()
            _, data, sop, eop, dw_count = beat
            assert int(dut.cpl_sop_o.value) == sop
            assert int(dut.cpl_eop_o.value) == eop
            assert int(dut.cpl_dw_count_o.value) == dw_count
            mask = (1 << (32 * dw_count)) - 1
            assert int(dut.cpl_data_o.value) & mask == data, "payload"
            if eop:
                assert int(dut.cpl_malformed_o.value) == late_bad, "cpl_malformed_o"
            got = int(dut.cpl_posted_seq_o.value)
            assert got == posted_before, \
                f"completion carries posted number {got}, expected {posted_before}"
            if header is not None:
                for field, want in header.items():
                    got = int(getattr(dut, f"cpl_{field}_o").value)
                    assert got == want, f"header {field}: got {got:#x} expected {want:#x}"

        if int(dut.posted_data_valid_o.value):
            assert self.expected_data, "posted payload beat the model does not expect"
            want = self.expected_data.popleft()
            assert int(dut.posted_data_o.value) == want, "posted payload beat"
        if int(dut.posted_valid_o.value):
            assert self.expected_posted, "posted request the model does not expect"
            want = self.expected_posted.popleft()
            assert int(dut.posted_hdr_o.value) == want["hdr"], "posted header"
            assert int(dut.posted_kind_o.value) == want["kind"], "posted kind"
            assert int(dut.posted_drop_o.value) == want["drop"], "posted drop flag"
            assert int(dut.posted_beats_o.value) == len(want["data"]), "posted beat count"
            self.posted_pushed += 1
        if int(dut.np_valid_o.value):
            assert self.expected_np, "non-posted request the model does not expect"
            want = self.expected_np.popleft()
            assert int(dut.np_hdr_o.value) == want["hdr"], "non-posted header"
            assert int(dut.np_kind_o.value) == want["kind"], "non-posted kind"
            assert int(dut.np_barrier_o.value) == self.posted_pushed % 65536, "barrier"
        if int(dut.rx_take_valid_o.value):
            self.events.append(("take", int(dut.rx_take_class_o.value),
                                int(dut.rx_take_data_o.value)))
        if int(dut.rx_release_valid_o.value):
            self.events.append(("release", int(dut.rx_release_class_o.value),
                                int(dut.rx_release_data_o.value)))
        assert int(dut.malformed_o.value) == int(dut.malformed_tlp_o.value)
        assert int(dut.dropped_request_o.value) == int(dut.unsupported_req_o.value)
        for key, signal in (("malformed", dut.malformed_o), ("peer", dut.peer_cpl_sop_o),
                            ("dropped", dut.dropped_request_o),
                            ("poisoned", dut.poisoned_req_o)):
            if int(signal.value):
                self.events.append((key,))

    async def cycle(self):
        await FallingEdge(self.top.clk_i)
        self.since_reset += 1
        self.drive()
        await ReadOnly()
        self.check()

    async def run(self, limit):
        for _ in range(limit):
            await self.cycle()
            if not self.cases and self.current is None and not self.expected_beats and \
                    not self.expected_posted and not self.expected_np:
                break
        else:
            raise AssertionError("stream did not drain")
        for _ in range(3):
            await self.cycle()
        self.compare_events()

    def compare_events(self):
        # Events of one TLP may come in a different cycle order (malformed at eop), so compare
        # per kind in TLP order
        assert not self.expected_data, "posted payload beats missing"
        for kind in ("take", "release", "malformed", "peer", "dropped", "poisoned"):
            got = [event for event in self.events if event[0] == kind]
            want = [event for event in self.expected_events if event[0] == kind]
            assert got == want, f"{kind} events differ: {len(got)} seen, {len(want)} expected"
        self.events.clear()
        self.expected_events.clear()


async def make_bench(top, seed, **options):
    await start_clock(top)
    bench = RxBench(top, random.Random(seed), **options)
    await bench.reset()
    return bench


@cocotb.test()
async def random_tlps(dut):
    """Completions, requests, messages and malformed TLPs with stalls on both sides."""
    bench = await make_bench(dut, 41)
    dut = bench.dut
    for _ in range(1500):
        bench.add(build_case(bench.rng, bench.beat_dws))
    await bench.run(40000)
    dut._log.info("%s", bench.counts)
    assert min(bench.counts[key] for key in MAIN_COUNTS) > 20
    assert bench.counts.get("poisoned", 0) > 0


@cocotb.test()
async def random_tlps_wide(dut):
    """The same on a 256-bit build: eight DWs per beat."""
    bench = await make_bench(dut, 44, name="u_rx_parser_wide", beat_dws=8)
    dut = bench.dut
    for _ in range(600):
        bench.add(build_case(bench.rng, bench.beat_dws))
    await bench.run(40000)
    assert min(bench.counts[key] for key in MAIN_COUNTS) > 10


async def late_faults_on(dut, seed, **options):
    bench = await make_bench(dut, seed, **options)
    for _ in range(160):
        if bench.rng.random() < 0.5:
            bench.add(faulty_request(bench.rng, bench.beat_dws))
        else:
            bench.add(build_case(bench.rng, bench.beat_dws))
    await bench.run(20000)
    dut._log.info("%s", bench.counts)
    assert bench.counts["malformed"] > 40


@cocotb.test()
async def late_faults(dut):
    """Requests whose payload faults show only after sop, between ordinary TLPs. A non-posted
    one gives its credits back at eop."""
    await late_faults_on(dut, 45)


@cocotb.test()
async def late_faults_wide(dut):
    """The same on the 256-bit build."""
    await late_faults_on(dut, 46, name="u_rx_parser_wide", beat_dws=8)


@cocotb.test()
async def back_to_back(dut):
    """No gaps and no back-pressure: one beat per cycle."""
    bench = await make_bench(dut, 42)
    dut = bench.dut
    bench.gap = 0.0
    bench.cpl_ready_rate = 1.0
    beats = 0
    for _ in range(300):
        case = build_case(bench.rng, bench.beat_dws)
        beats += len(case["beats"])
        bench.add(case)
    cycles = 0
    while bench.cases or bench.current is not None or bench.expected_beats or \
            bench.expected_posted or bench.expected_np:
        await bench.cycle()
        cycles += 1
        assert cycles < 10 * beats
    assert cycles <= beats + 3, f"{beats} beats took {cycles} cycles"
    for _ in range(3):
        await bench.cycle()
    bench.compare_events()


@cocotb.test()
async def reset_in_traffic(dut):
    """Block reset in mid-TLP, ready low in reset, then a completion in the first cycle after."""
    bench = await make_bench(dut, 43)
    dut = bench.dut
    for round_index in range(3):
        for _ in range(50):
            bench.add(build_case(bench.rng, bench.beat_dws))
        for _ in range(40 + 13 * round_index):
            await bench.cycle()
        await RisingEdge(bench.top.clk_i)
        bench.top.rst_ni.value = 0
        bench.dut.rx_valid_i.value = 1
        await RisingEdge(bench.top.clk_i)
        await ReadOnly()
        assert not int(dut.rx_ready_o.value), "rx_ready_o high in reset"
        await FallingEdge(bench.top.clk_i)
        await bench.reset()
        bench.gap = 0.0
        tlp = random_cpl(bench.rng, OURS, length=20)
        bench.add(judge(tlp, pack_beats(hdr_to_int(tlp.pack_header()), payload_dws(tlp),
                                        bench.beat_dws),
                        fourdw=False, payload=20, beat_dws=bench.beat_dws))
        bench.drive()
        await ReadOnly()
        assert int(dut.rx_valid_i.value), "no completion offered in the first cycle"
        bench.check()
        bench.gap = 0.2
        await bench.run(2000)


@cocotb.test()
async def peer_reads_hold_credits(dut):
    """Peer reads up to the advertised non-posted header credits, with the router taking none,
    never hold the receive stream, and each read's header credit comes back only when the router
    takes it. The reads reach the router whole and in order."""
    bench = await make_bench(dut, 47)
    dut = bench.dut
    credits = CreditModel.ADVERT[FC_NONPOSTED][0]
    dut.peer_hit_i.value = 1
    dut.peer_np_ready_i.value = 0
    headers = []
    for tag in range(credits):
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_READ_64 if tag & 1 else TlpType.MEM_READ
        tlp.requester_id = PcieId.from_int(0x0200)
        tlp.tag = tag
        tlp.set_addr_be(((1 << 36) if tag & 1 else 0) | 0x1000 * (tag + 1), 4096)
        headers.append(hdr_to_int(tlp.pack_header()))

    releases = []
    refused = 0

    async def sample():
        nonlocal refused
        await ReadOnly()
        if int(dut.rx_valid_i.value) and not int(dut.rx_ready_o.value):
            refused += 1
        if int(dut.rx_release_valid_o.value):
            releases.append(int(dut.rx_release_class_o.value))

    # rx_ready_o rises in the second cycle after reset
    for _ in range(4):
        await FallingEdge(bench.top.clk_i)

    # Every read offered back to back while the router takes nothing
    cycles = 0
    for header in headers:
        while True:
            cycles += 1
            assert cycles < 8 * credits, (f"receive stream held after {headers.index(header)} "
                                          f"peer reads with the router taking none")
            await FallingEdge(bench.top.clk_i)
            dut.rx_valid_i.value = 1
            dut.rx_hdr_i.value = header
            dut.rx_data_i.value = 0
            dut.rx_sop_i.value = 1
            dut.rx_eop_i.value = 1
            dut.rx_dw_count_i.value = 0
            await sample()
            if int(dut.rx_ready_o.value):
                break
    await FallingEdge(bench.top.clk_i)
    dut.rx_valid_i.value = 0
    for _ in range(20):
        await sample()
        await FallingEdge(bench.top.clk_i)
    assert refused == 0, (f"rx_ready_o refused a beat in {refused} cycles with {credits} peer "
                          f"reads, the non-posted header credits advertised")
    assert not releases, f"{len(releases)} credits released before the router took a read"

    # The router takes them one a cycle, and every read returns one non-posted header credit
    dut.peer_np_ready_i.value = 1
    taken = []
    for _ in range(4 * credits):
        await ReadOnly()
        if int(dut.peer_np_valid_o.value):
            taken.append(int(dut.peer_np_hdr_o.value))
        if int(dut.rx_release_valid_o.value):
            releases.append(int(dut.rx_release_class_o.value))
            assert int(dut.rx_release_data_o.value) == 0, "data credits released for a read"
        assert len(releases) <= len(taken), "credit released before its read left"
        await FallingEdge(bench.top.clk_i)
    assert taken == headers, f"{len(taken)} reads reached the router, {credits} expected in order"
    assert releases == [FC_NONPOSTED] * credits, (
        f"releases {releases}, one non-posted header credit per read expected")


def spills(header, beat_dws):
    """A completion whose payload, placed at its address, needs one more row than it has
    beats, so that the reassembly engine writes one row more than the beats it takes."""
    if not header["with_data"]:
        return False
    length = header["length"] or 1024
    shift = (header["lower_addr"] >> 2) & (beat_dws - 1)
    return shift + ((length - 1) & (beat_dws - 1)) >= beat_dws


# The reassembly engine holds two events per source, so no more gaps than that are ever owed
MAX_OWED = 4


async def gaps_on(dut, seed, **options):
    bench = await make_bench(dut, seed, **options)
    dut = bench.dut
    rng = bench.rng
    bench.gap = 0.0
    bench.cpl_ready_rate = 1.0
    for _ in range(800):
        bench.add(build_case(rng, bench.beat_dws))
    owed = 0
    last_event_gap = False
    doubt = 0
    counts = dict(event_gaps=0, spill_gaps=0, asks=0, cycles=0)
    for _ in range(40000):
        await FallingEdge(bench.top.clk_i)
        bench.since_reset += 1
        bench.drive()
        if rng.random() < 0.05:
            doubt ^= 1
        asks = rng.choice((0, 0, 0, 0, 1, 1, 2)) if bench.since_reset > 3 else 0
        dut.event_asks_i.value = asks
        dut.pair_doubt_i.value = doubt
        await ReadOnly()
        ready = int(dut.rx_ready_o.value)
        if bench.since_reset > 2:
            assert ready == int(not bench.gap_expected), \
                f"rx_ready_o {ready} where the gap rule expects {int(not bench.gap_expected)}"
            counts["cycles"] += 1

        # The rule for the next cycle, from this cycle's beat and inputs
        case = bench.current
        accept = case is not None and bench.offered and ready
        beat = case["beats"][bench.beat_index] if case is not None else None
        eop = bool(beat[3]) if beat is not None else False
        first = case is None or bench.beat_index == 0
        next_first = eop if accept else first
        spill_gap = (accept and eop and case["forward"] is not None and doubt
                     and spills(case["forward"]["header"], bench.beat_dws))
        owed += asks
        counts["asks"] += asks
        event_gap = owed > 0 and next_first and not last_event_gap
        last_event_gap = event_gap and not spill_gap
        owed = min(owed - last_event_gap, MAX_OWED)
        counts["event_gaps"] += last_event_gap
        counts["spill_gaps"] += bool(spill_gap)

        bench.check()
        bench.gap_expected = bool(spill_gap or event_gap)
        if not bench.cases and bench.current is None and not bench.expected_beats and \
                not bench.expected_posted and not bench.expected_np:
            break
    else:
        raise AssertionError("stream did not drain")
    await FallingEdge(bench.top.clk_i)
    bench.drive()
    dut.event_asks_i.value = 0
    await ReadOnly()
    bench.check()
    for _ in range(3):
        await bench.cycle()
    bench.compare_events()
    dut._log.info("%s", counts)
    assert counts["spill_gaps"] > 20, "too few completions spilled while in doubt"
    assert counts["event_gaps"] > 200, "too few gaps for events"


@cocotb.test()
async def gaps_for_reassembly(dut):
    """Events reported by the reassembly engine and its doubt about a spill cell, under a
    stream of every kind of TLP with no gaps of its own. rx_ready_o must fall for exactly one
    cycle per reported event at a TLP boundary, never for two events in a row, and for the
    cycle after a final completion beat that spills while the doubt is reported, and be high in
    every other cycle."""
    await gaps_on(dut, 48)


@cocotb.test()
async def gaps_for_reassembly_wide(dut):
    """The same on the 256-bit build."""
    await gaps_on(dut, 49, name="u_rx_parser_wide", beat_dws=8)
