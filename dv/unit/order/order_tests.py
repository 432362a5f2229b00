"""Ordering queues, transmit arbiter and credit manager against an ordering and credit model."""

import random
import struct
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.pcie.core.tlp import Tlp, TlpAttr, TlpType
from cocotbext.pcie.core.utils import PcieId

FC_POSTED, FC_NONPOSTED, FC_COMPLETION = 0, 1, 2
HOST, PEER = 0, 1
DATA_BITS = int(cocotb.plusargs.get("data_bits", 512))
BEAT_DWS = DATA_BITS // 32
CPL_LINES = 8192 * 8 // DATA_BITS
MAX_TLP_BEATS = 128 // BEAT_DWS
# Completions of one request that fill the buffer exactly: 32 of them, with the payload that
# makes the sum of their line bounds equal the buffer
FULL_TLPS = 32
FULL_DWS = (CPL_LINES - FULL_TLPS) * BEAT_DWS // FULL_TLPS
# The inbound engine reserves one completion of at most MPS (512 bytes) at a time, and its
# grant is high while the held bound of the cycle before leaves room for two of them
HOST_CPL_DWS = 128
HOST_CPL_LINES = HOST_CPL_DWS // BEAT_DWS + 1
HOST_ROOM = CPL_LINES - 2 * HOST_CPL_LINES
PORT_ID = 0x0100
PEER_IDS = (0x0200, 0x0300, 0x0400, 0x0500, 0x0600, 0x0700)

STREAMS = ("posted", "peer_posted", "peer_np", "ib_cpl", "peer_cpl")
STREAM_SOURCE = {"posted": (FC_POSTED, HOST), "peer_posted": (FC_POSTED, PEER),
                 "peer_np": (FC_NONPOSTED, PEER), "ib_cpl": (FC_COMPLETION, HOST),
                 "peer_cpl": (FC_COMPLETION, PEER)}


def hdr_to_int(pkt):
    """Header bytes as the 128-bit sideband: DW i in bits 32*i+31..32*i."""
    value = 0
    for index in range(len(pkt) // 4):
        (dw,) = struct.unpack_from(">L", pkt, 4 * index)
        value |= dw << (32 * index)
    return value


def data_credits(tlp):
    return (tlp.length + 3) // 4 if tlp.fmt_type in (
        TlpType.MEM_WRITE, TlpType.MEM_WRITE_64, TlpType.CPL_DATA, TlpType.CFG_WRITE_0) else 0


class Credits:
    """Transmit credit limits and consumed counts, with the modular test of the PCIe rules."""

    def __init__(self):
        self.limit = {c: [0, 0] for c in range(3)}
        self.infinite = {c: [False, False] for c in range(3)}
        self.consumed = {c: [0, 0] for c in range(3)}

    def update(self, fc_class, init, hdr, data):
        if init:
            self.limit[fc_class] = [hdr, data]
            self.infinite[fc_class] = [hdr == 0, data == 0]
            return
        for part, value in enumerate((hdr, data)):
            if not self.infinite[fc_class][part]:
                self.limit[fc_class][part] = value

    def fits(self, fc_class, data):
        for part, (need, bits) in enumerate(((1, 8), (data, 12))):
            if self.infinite[fc_class][part]:
                continue
            modulus = 1 << bits
            if (self.limit[fc_class][part] - self.consumed[fc_class][part] - need) % modulus \
                    > modulus // 2:
                return False
        return True

    def consume(self, fc_class, data):
        self.consumed[fc_class][0] = (self.consumed[fc_class][0] + 1) % 256
        self.consumed[fc_class][1] = (self.consumed[fc_class][1] + data) % 4096

    def room(self, fc_class, part, step):
        """A raised limit at most half the counter ahead of what was consumed."""
        modulus = (256, 4096)[part]
        limit = self.limit[fc_class][part]
        ahead = (limit - self.consumed[fc_class][part]) % modulus
        return (limit + max(0, min(step, modulus // 2 - ahead))) % modulus


class Stream:
    """Source of whole TLPs on one valid/ready beat stream, with gaps inside and between TLPs."""

    def __init__(self, bench, prefix):
        self.bench = bench
        self.dut = bench.dut
        self.prefix = prefix
        self.tlps = deque()
        self.beat = None
        self.gap = 0.2
        self.budget = None

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def clear(self):
        self.tlps.clear()
        self.beat = None

    def drive(self):
        held = self.budget is not None and self.budget <= 0
        if self.beat is None and self.tlps and not held and self.bench.rng.random() >= self.gap:
            record = self.tlps[0]
            self.beat = record["beats"][record["next"]]
        if self.beat is None:
            self.signal("valid_i").value = 0
            return
        hdr, data, sop, eop, dw_count = self.beat
        self.signal("valid_i").value = 1
        self.signal("hdr_i").value = hdr
        self.signal("data_i").value = data
        self.signal("sop_i").value = sop
        self.signal("eop_i").value = eop
        self.signal("dw_count_i").value = dw_count
        if self.prefix == "posted":
            self.dut.posted_seq_last_i.value = int(self.tlps[0]["seq_last"])

    def sampled(self):
        """After ReadOnly: returns the record whose beat was taken, and whether it was its sop."""
        if self.beat is None or not int(self.signal("ready_o").value):
            return None, False
        record = self.tlps[0]
        sop = record["next"] == 0
        record["next"] += 1
        if self.budget is not None:
            self.budget -= 1
        if record["next"] == len(record["beats"]):
            self.tlps.popleft()
        self.beat = None
        return record, sop


def beats_of(rng, hdr, length, with_data):
    if not with_data:
        return [(hdr, 0, 1, 1, 0)]
    beats = []
    left = length
    while left:
        count = min(left, BEAT_DWS)
        left -= count
        beats.append((hdr, rng.getrandbits(32 * count), int(not beats), int(left == 0), count))
    return beats


class OrderBench:
    """Drives every source, and checks each TLP on the link against the ordering rules."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.streams = {name: Stream(self, name) for name in STREAMS}
        self.serial = 0
        self.cycle_count = 0
        self.ready_rate = 0.8
        self.np_rate = 0.7
        self.weights = (1, 1)
        self.stall_cycles = 0
        self.contained = 0
        self.reset_model()

    def reset_model(self):
        self.credits = Credits()
        self.updates = deque()
        self.link_up = 0
        for stream in self.streams.values():
            stream.clear()
        self.np_pending = deque()
        self.reserve_pending = {"ib_cpl": deque(), "peer_cpl": deque()}
        self.reserved = {"ib_cpl": [0, 0], "peer_cpl": [0, 0]}
        self.held_before = 0
        self.peer_shown = None
        self.unused_now = {}
        self.bursts = deque()
        self.take_now = None
        self.taken = [0, 0]
        self.outstanding = {}
        self.expected = {(c, s): deque() for c in range(3) for s in (HOST, PEER)}
        self.consumes = {c: deque() for c in range(3)}
        self.current = None
        self.last_class = FC_COMPLETION
        self.passed_by = [0, 0, 0]
        self.sent = {FC_POSTED: 0, FC_NONPOSTED: 0, FC_COMPLETION: 0}
        self.sent_source = {(c, s): 0 for c in range(3) for s in (HOST, PEER)}
        self.latency = {FC_NONPOSTED: [], FC_COMPLETION: []}
        self.stall_pulses = []
        self.tx_after_contain = 0

    # Traffic
    def next_serial(self):
        self.serial = (self.serial + 1) % 65536
        return self.serial

    def host_write(self, tlps=None, length=None):
        """One burst: it takes its posted number with one take pulse, as the write engine does
        when the last W beat is buffered, and its MWr follow on the host stream."""
        tlps = tlps or self.rng.randint(1, 3)
        burst = []
        for index in range(tlps):
            tlp = Tlp()
            tlp.fmt_type = TlpType.MEM_WRITE_64
            tlp.requester_id = PcieId.from_int(PORT_ID)
            dws = length or self.rng.choice((1, 16, 128, self.rng.randint(1, 128)))
            tlp.set_addr_be((1 << 40) + self.next_serial() * 4096, 4 * dws)
            record = self.make_record(tlp, FC_POSTED, HOST)
            record["seq_last"] = index == tlps - 1
            burst.append(record)
        self.bursts.append(burst)

    def peer_write(self, rid=None, length=None):
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_WRITE
        tlp.requester_id = PcieId.from_int(rid if rid is not None else self.rng.choice(PEER_IDS))
        dws = length or self.rng.choice((1, 16, self.rng.randint(1, 128)))
        tlp.set_addr_be(self.next_serial() * 4096, 4 * dws)
        self.streams["peer_posted"].tlps.append(self.make_record(tlp, FC_POSTED, PEER))

    def host_read(self, config_write=False):
        tlp = Tlp()
        data = None
        tlp.requester_id = PcieId.from_int(PORT_ID)
        tlp.tag = self.serial & 0xFF
        if config_write:
            tlp.fmt_type = TlpType.CFG_WRITE_0
            tlp.dest_id = PcieId.from_int(self.next_serial())
            tlp.address = 4 * self.rng.randrange(1024)
            tlp.first_be = 0xF
            tlp.length = 1
            data = self.rng.getrandbits(32)
        else:
            tlp.fmt_type = TlpType.MEM_READ_64
            tlp.set_addr_be((1 << 40) + self.next_serial() * 4096, 4 * self.rng.randint(1, 128))
        record = self.make_record(tlp, FC_NONPOSTED, HOST)
        if data is not None:
            hdr = record["beats"][0][0]
            record["beats"] = [(hdr, data, 1, 1, 1)]
        record["np_data"] = data or 0
        self.np_pending.append(record)

    def peer_read(self, rid=None, ido=False):
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_READ
        tlp.requester_id = PcieId.from_int(rid if rid is not None else self.rng.choice(PEER_IDS))
        tlp.attr = TlpAttr.IDO if ido else TlpAttr(0)
        tlp.set_addr_be(self.next_serial() * 4096, 4 * self.rng.randint(1, 64))
        self.streams["peer_np"].tlps.append(self.make_record(tlp, FC_NONPOSTED, PEER, ido=ido))

    def completions(self, stream, count=None, ro=None, ido=None, completer=None, length=None):
        """Completions of one request, reserved together before the first is sent. The inbound
        engine reserves each completion on its own."""
        source = STREAM_SOURCE[stream][1]
        group = []
        for _ in range(count or self.rng.randint(1, 4)):
            tlp = Tlp()
            tlp.fmt_type = TlpType.CPL_DATA
            with_ro = self.rng.random() < 0.25 if ro is None else ro
            with_ido = self.rng.random() < 0.25 if ido is None else ido
            tlp.attr = (TlpAttr.RO if with_ro else TlpAttr(0)) | \
                (TlpAttr.IDO if with_ido else TlpAttr(0))
            if completer is not None:
                tlp.completer_id = PcieId.from_int(completer)
            elif source == HOST:
                tlp.completer_id = PcieId.from_int(PORT_ID)
            else:
                tlp.completer_id = PcieId.from_int(self.rng.choice(PEER_IDS))
            serial = self.next_serial()
            tlp.requester_id = PcieId.from_int(serial & 0xFF00)
            tlp.tag = serial & 0xFF
            tlp.length = length or self.rng.choice((1, 16, 32, self.rng.randint(1, 64)))
            tlp.byte_count = 4 * tlp.length
            group.append(self.make_record(tlp, FC_COMPLETION, source, ro=with_ro, ido=with_ido))
        if stream == "ib_cpl":
            self.reserve_pending[stream].extend([record] for record in group)
        else:
            self.reserve_pending[stream].append(group)

    def make_record(self, tlp, fc_class, source, ro=False, ido=False):
        hdr = hdr_to_int(tlp.pack_header())
        with_data = tlp.fmt_type in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64, TlpType.CPL_DATA)
        return dict(hdr=hdr, beats=beats_of(self.rng, hdr, tlp.length, with_data), next=0,
                    fc_class=fc_class, source=source, ro=ro, ido=ido,
                    rid=int(tlp.completer_id) if fc_class == FC_COMPLETION
                    else int(tlp.requester_id),
                    credits=data_credits(tlp), seq_last=True,
                    dws=tlp.length if with_data else 0)

    # Credits
    def update(self, fc_class, init, hdr, data):
        self.updates.append((fc_class, init, hdr, data))

    def raise_limit(self, fc_class, hdr_step, data_step):
        self.update(fc_class, 0, self.credits.room(fc_class, 0, hdr_step),
                    self.credits.room(fc_class, 1, data_step))

    def bring_up(self, hdr=(20, 20, 0), data=(300, 8, 0)):
        for fc_class in (FC_POSTED, FC_NONPOSTED, FC_COMPLETION):
            self.update(fc_class, 1, hdr[fc_class], data[fc_class])
        self.link_up = 1

    # One cycle
    def idle_inputs(self):
        dut = self.dut
        for name in ("link_up_i", "update_valid_i", "update_init_i", "update_class_i",
                     "update_hdr_i", "update_data_i", "contained_i", "weight_i",
                     "credit_stall_cycles_i", "posted_take_i", "posted_seq_last_i",
                     "np_valid_i", "np_hdr_i", "np_data_i", "tx_ready_i"):
            getattr(dut, name).value = 0
        for stream in STREAMS:
            for field in ("valid_i", "hdr_i", "data_i", "sop_i", "eop_i", "dw_count_i"):
                getattr(dut, f"{stream}_{field}").value = 0
        for stream in ("ib_cpl", "peer_cpl"):
            for field in ("reserve_valid_i", "reserve_dws_i", "reserve_tlps_i", "unused_valid_i",
                          "unused_dws_i", "unused_tlps_i"):
                getattr(dut, f"{stream}_{field}").value = 0
        dut.port_id_i.value = PORT_ID

    def drive(self):
        dut, rng = self.dut, self.rng
        dut.link_up_i.value = self.link_up
        dut.contained_i.value = self.contained
        dut.weight_i.value = self.weights[HOST] | self.weights[PEER] << 4
        dut.credit_stall_cycles_i.value = self.stall_cycles
        # One take per cycle; the burst's MWr may be offered from the same cycle
        self.take_now = None
        if self.bursts:
            self.take_now = self.taken[HOST]
            self.taken[HOST] += 1
            for record in self.bursts.popleft():
                record["number"] = self.take_now
                self.streams["posted"].tlps.append(record)
        dut.posted_take_i.value = int(self.take_now is not None)
        for stream in self.streams.values():
            stream.drive()
        self.np_push = None
        if self.np_pending and int(dut.np_ready_o.value) and rng.random() < self.np_rate:
            self.np_push = self.np_pending[0]
            dut.np_valid_i.value = 1
            dut.np_hdr_i.value = self.np_push["hdr"]
            dut.np_data_i.value = self.np_push["np_data"]
        else:
            dut.np_valid_i.value = 0
        self.reserve_now = {}
        for stream, pending in self.reserve_pending.items():
            signal = getattr(dut, f"{stream}_reserve_valid_i")
            if pending:
                dws = sum(record["dws"] for record in pending[0])
                self.reserve_now[stream] = (dws, len(pending[0]))
                signal.value = 1
                getattr(dut, f"{stream}_reserve_dws_i").value = dws
                getattr(dut, f"{stream}_reserve_tlps_i").value = len(pending[0])
            else:
                signal.value = 0
        for stream in ("ib_cpl", "peer_cpl"):
            unused = self.unused_now.get(stream)
            getattr(dut, f"{stream}_unused_valid_i").value = int(unused is not None)
            if unused is not None:
                getattr(dut, f"{stream}_unused_dws_i").value = unused[0]
                getattr(dut, f"{stream}_unused_tlps_i").value = unused[1]
        dut.tx_ready_i.value = int(rng.random() < self.ready_rate)
        self.update_now = self.updates.popleft() if self.updates else None
        if self.update_now:
            fc_class, init, hdr, data = self.update_now
            dut.update_valid_i.value = 1
            dut.update_init_i.value = init
            dut.update_class_i.value = fc_class
            dut.update_hdr_i.value = hdr
            dut.update_data_i.value = data
        else:
            dut.update_valid_i.value = 0

    def required(self, record):
        """Posted numbers that this entry may not pass, from the PCIe ordering table."""
        if record["fc_class"] == FC_COMPLETION and record["ro"]:
            return []
        if record["ido"]:
            return [key for key, rid in self.outstanding.items() if rid == record["rid"]]
        return list(self.outstanding)

    def enqueue(self, record):
        record["required"] = self.required(record)
        record["enqueued"] = self.cycle_count
        self.expected[(record["fc_class"], record["source"])].append(record)

    def check(self):
        dut, credits = self.dut, self.credits
        cycle = self.cycle_count

        # Reservations: a completion of d DWs takes at most d // (beat DWs) + 1 lines. The model
        # frees a reservation when the beat leaves on the link, later than the queue does, so a
        # take may exceed its view by the three beats between queue and link, and a refusal
        # must exceed it. Neither is checked while contained, when dropped beats free their
        # reservation at once. Both grants are flops. The host's grant says that the held bound
        # of the cycle before left room for two completions of 128 DWs, and a request is taken
        # with it. A peer request is granted in the cycle after the one it was compared in.
        def take(stream, dws, tlps):
            held_dws, held_tlps = self.reserved[stream]
            bound = (held_dws + dws) // BEAT_DWS + held_tlps + tlps
            assert self.contained or bound <= CPL_LINES + 6, \
                f"{stream} granted {dws} DWs and {tlps} TLPs, bound {bound}"
            self.reserved[stream] = [held_dws + dws, held_tlps + tlps]
            for record in self.reserve_pending[stream].popleft():
                self.streams[stream].tlps.append(record)

        def held(stream):
            held_dws, held_tlps = self.reserved[stream]
            return held_dws // BEAT_DWS + held_tlps

        granted = int(dut.ib_cpl_grant_o.value)
        assert self.contained or granted == 0 or self.held_before <= HOST_ROOM + 6, \
            f"ib_cpl grant with {self.held_before} lines held the cycle before"
        assert self.contained or granted or self.held_before > HOST_ROOM, \
            f"ib_cpl grant low with {self.held_before} lines held the cycle before"
        self.held_before = held("ib_cpl")
        if granted and "ib_cpl" in self.reserve_now:
            take("ib_cpl", *self.reserve_now["ib_cpl"])

        granted = int(dut.peer_cpl_grant_o.value)
        shown = self.reserve_now.get("peer_cpl")
        compared = self.peer_shown
        if granted:
            assert compared is not None and compared[0] == shown, \
                "peer_cpl grant without a request compared in the cycle before"
            take("peer_cpl", *shown)
            self.peer_shown = None
        else:
            if compared is not None:
                assert self.contained or compared[1] > CPL_LINES, \
                    f"peer_cpl refused {compared[0]}, bound {compared[1]}"
            if shown is not None:
                dws, tlps = shown
                self.peer_shown = (shown, (self.reserved["peer_cpl"][0] + dws) // BEAT_DWS
                                   + self.reserved["peer_cpl"][1] + tlps)
            else:
                self.peer_shown = None

        # Round-robin among the classes with a head and credits: a ready class is passed by at
        # most two TLPs of the others
        eligible = int(dut.need_valid_o.value) & int(dut.tx_ok_o.value)
        picked = int(dut.consume_class_o.value) if int(dut.consume_valid_o.value) else None
        for fc_class in range(3):
            if not eligible >> fc_class & 1 or picked == fc_class:
                self.passed_by[fc_class] = 0
            elif picked is not None:
                self.passed_by[fc_class] += 1
                assert self.passed_by[fc_class] <= 2, f"class {fc_class} passed three times"
        if picked is not None:
            fc_class = picked
            order = [(self.last_class + step) % 3 for step in (1, 2, 3)]
            first = next((c for c in order if eligible >> c & 1), None)
            assert fc_class == first, \
                f"class {fc_class} picked, {first} was next after {self.last_class}"
            assert not self.contained, "TLP picked while contained"
            self.last_class = fc_class
            self.consumes[fc_class].append(cycle)

        # Link side: whole TLPs, each source in order, ordering table on every sop
        if int(dut.tx_valid_o.value) and int(dut.tx_ready_i.value):
            self.on_tx(cycle)

        # Inputs taken at this edge
        if self.np_push is not None and int(dut.np_ready_o.value):
            self.enqueue(self.np_pending.popleft())
        elif self.np_push is not None:
            raise AssertionError("NP queue refused a push it offered room for")
        for name, stream in self.streams.items():
            record, sop = stream.sampled()
            if record is None or not sop:
                continue
            if name == "posted":
                self.expected[(FC_POSTED, HOST)].append(record)
            elif name == "peer_posted":
                record["number"] = self.taken[PEER]
                self.taken[PEER] += 1
                self.outstanding[(PEER, record["number"])] = record["rid"]
                self.expected[(FC_POSTED, PEER)].append(record)
            else:
                self.enqueue(record)
        # A number taken now binds only entries that arrive after this cycle
        if self.take_now is not None:
            self.outstanding[(HOST, self.take_now)] = PORT_ID
        for stream, (dws, tlps) in self.unused_now.items():
            self.reserved[stream][0] -= dws
            self.reserved[stream][1] -= tlps
        self.unused_now = {}
        if self.update_now:
            credits.update(*self.update_now)
        if int(dut.credit_stall_o.value):
            self.stall_pulses.append(cycle)

    def on_tx(self, cycle):
        dut = self.dut
        beat = (int(dut.tx_hdr_o.value), int(dut.tx_data_o.value), int(dut.tx_sop_o.value),
                int(dut.tx_eop_o.value), int(dut.tx_dw_count_o.value))
        if self.contained:
            self.tx_after_contain += 1
            assert self.tx_after_contain <= 1, "more than the held beat sent while contained"
            return
        if self.current is None:
            assert beat[2], "TLP does not start with sop"
            heads = [key for key, queue in self.expected.items()
                     if queue and queue[0]["hdr"] == beat[0]]
            assert len(heads) == 1, f"sop header {beat[0]:032x} is the head of no source"
            record = self.expected[heads[0]].popleft()
            fc_class = record["fc_class"]
            assert self.consumes[fc_class], f"class {fc_class} sent without a pick"
            self.consumes[fc_class].popleft()
            assert credits_ok(self.credits, fc_class, record["credits"]), \
                f"class {fc_class} sent beyond its credits"
            self.credits.consume(fc_class, record["credits"])
            if fc_class != FC_POSTED:
                late = [key for key in record.get("required", []) if key in self.outstanding]
                assert not late, f"{record['hdr']:032x} passed posted {late}"
                self.latency[fc_class].append(cycle - record["enqueued"])
            self.current = (record, 0)
        record, index = self.current
        want = record["beats"][index]
        if record["fc_class"] == FC_COMPLETION:
            held = self.reserved[("ib_cpl", "peer_cpl")[record["source"]]]
            held[0] -= want[4]
            held[1] -= want[3]
        assert beat[2:] == want[2:], f"beat framing {beat[2:]} expected {want[2:]}"
        if want[4]:
            mask = (1 << (32 * want[4])) - 1
            assert beat[1] & mask == want[1], "payload"
        if not beat[3]:
            self.current = (record, index + 1)
            return
        self.current = None
        fc_class = record["fc_class"]
        self.sent[fc_class] += 1
        self.sent_source[(fc_class, record["source"])] += 1
        if fc_class == FC_POSTED and record["seq_last"]:
            del self.outstanding[(record["source"], record["number"])]

    async def cycle(self):
        await FallingEdge(self.dut.clk_i)
        self.drive()
        await ReadOnly()
        self.check()
        self.cycle_count += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    def pending(self):
        return (self.np_pending or self.bursts or any(s.tlps for s in self.streams.values())
                or any(self.reserve_pending.values()) or any(self.expected.values())
                or self.current is not None)

    async def drain(self, limit, top_up=True):
        self.ready_rate = 1.0
        for stream in self.streams.values():
            stream.gap = 0.0
        for _ in range(limit):
            if top_up and not self.updates:
                for fc_class in (FC_POSTED, FC_NONPOSTED, FC_COMPLETION):
                    self.raise_limit(fc_class, 40, 1200)
            await self.cycle()
            if not self.pending():
                return
        raise AssertionError(f"not drained: sent {self.sent}, expected "
                             f"{ {k: len(v) for k, v in self.expected.items() if v} }")

    def random_traffic(self, rates):
        rng = self.rng
        if rng.random() < rates.get("host_write", 0):
            self.host_write()
        if rng.random() < rates.get("peer_write", 0):
            self.peer_write()
        if rng.random() < rates.get("host_read", 0):
            self.host_read(config_write=rng.random() < 0.2)
        if rng.random() < rates.get("peer_read", 0):
            self.peer_read(ido=rng.random() < 0.4)
        if rng.random() < rates.get("ib_cpl", 0):
            self.completions("ib_cpl")
        if rng.random() < rates.get("peer_cpl", 0):
            self.completions("peer_cpl")


def credits_ok(credits, fc_class, data):
    return credits.fits(fc_class, data)


async def make_bench(dut, seed):
    bench = OrderBench(dut, random.Random(seed))
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    bench.idle_inputs()
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
    await reset(bench)
    return bench


async def reset(bench, cycles=3):
    """Reset for some cycles; returns at the falling edge where reset ends."""
    dut = bench.dut
    dut.rst_ni.value = 0
    bench.idle_inputs()
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.reset_model()


ALL_RATES = dict(host_write=0.03, peer_write=0.03, host_read=0.06, peer_read=0.03, ib_cpl=0.03,
                 peer_cpl=0.02)


@cocotb.test()
async def random_traffic(dut):
    """Every source, RO and IDO at random, random credits, gaps and link back-pressure."""
    bench = await make_bench(dut, 41)
    bench.bring_up(hdr=(10, 6, 8), data=(200, 4, 300))
    for _ in range(6000):
        bench.random_traffic(ALL_RATES)
        if not bench.updates and bench.rng.random() < 0.05:
            fc_class = bench.rng.randrange(3)
            bench.raise_limit(fc_class, bench.rng.randrange(4), bench.rng.randrange(96))
        await bench.cycle()
    await bench.drain(8000)
    dut._log.info("sent %s by source %s", bench.sent, bench.sent_source)
    assert min(bench.sent_source.values()) > 40, bench.sent_source


@cocotb.test()
async def ro_and_ido(dut):
    """Blocked writes hold plain entries, while RO and IDO entries of other IDs pass them."""
    bench = await make_bench(dut, 42)
    bench.ready_rate = 1.0
    for stream in bench.streams.values():
        stream.gap = 0.0
    bench.bring_up(hdr=(1, 20, 0), data=(8, 8, 0))
    await bench.run(5)
    # One host write takes the only posted credit, the next one and a peer write then wait
    bench.host_write(tlps=1, length=4)
    await bench.run(20)
    bench.host_write(tlps=1, length=4)
    bench.peer_write(rid=PEER_IDS[0], length=4)
    await bench.run(20)
    assert bench.sent[FC_POSTED] == 1, bench.sent

    bench.completions("ib_cpl", count=1, ro=False, ido=False)
    bench.completions("peer_cpl", count=1, ro=True, ido=False, completer=PEER_IDS[1])
    await bench.run(30)
    assert bench.sent[FC_COMPLETION] == 1, "RO completion did not pass, or a plain one did"
    assert bench.sent_source[(FC_COMPLETION, PEER)] == 1

    # IDO with an ID that has no posted write outstanding passes, with the port's ID it waits
    bench.completions("peer_cpl", count=1, ro=False, ido=True, completer=PEER_IDS[1])
    bench.peer_read(rid=PEER_IDS[2], ido=True)
    await bench.run(30)
    assert bench.sent_source[(FC_COMPLETION, PEER)] == 2, bench.sent_source
    assert bench.sent[FC_NONPOSTED] == 1, "IDO read of another ID did not pass"
    bench.peer_read(rid=PEER_IDS[0], ido=True)
    bench.completions("peer_cpl", count=1, ro=False, ido=True, completer=PORT_ID)
    bench.host_read()
    await bench.run(40)
    assert bench.sent[FC_NONPOSTED] == 1, "read passed a write of its own ID"
    assert bench.sent_source[(FC_COMPLETION, PEER)] == 2, "completion passed a host write"

    # Posted credits return: everything leaves in order
    await bench.drain(2000)
    assert bench.sent[FC_NONPOSTED] == 3 and bench.sent[FC_COMPLETION] == 4


@cocotb.test()
async def steady_posted_fairness(dut):
    """A back-to-back posted stream neither starves reads and completions nor loses rate."""
    bench = await make_bench(dut, 43)
    bench.ready_rate = 1.0
    for stream in bench.streams.values():
        stream.gap = 0.0
    bench.np_rate = 1.0
    bench.bring_up(hdr=(0, 0, 0), data=(0, 0, 0))
    queued = 2
    busy = 0
    window = 0
    for cycle in range(4000):
        if len(bench.streams["posted"].tlps) < queued:
            bench.host_write(tlps=1, length=BEAT_DWS * MAX_TLP_BEATS)
        if cycle % 20 == 0:
            bench.host_read()
        if cycle % 30 == 0:
            bench.completions("ib_cpl", count=1, ro=False, ido=False)
        await bench.cycle()
        if cycle >= 200:
            window += 1
            busy += int(dut.tx_valid_o.value) and int(dut.tx_ready_i.value)
    await bench.drain(2000)
    # An entry waits for at most the queued writes and the one on the link, then for at most one
    # TLP of each other class, plus the queue, skid and register stages
    bound = (queued + 1) * MAX_TLP_BEATS + 2 * MAX_TLP_BEATS + 10
    worst = {c: max(v) for c, v in bench.latency.items()}
    dut._log.info("worst wait %s cycles (bound %d), link busy %.3f", worst, bound, busy / window)
    assert len(bench.latency[FC_NONPOSTED]) >= 195 and len(bench.latency[FC_COMPLETION]) >= 130
    assert max(worst.values()) <= bound, worst
    assert busy >= 0.99 * window, f"link busy {busy} of {window}"


@cocotb.test()
async def credits_withheld_per_class(dut):
    """Each class in turn runs out of credits while the other two keep flowing."""
    bench = await make_bench(dut, 44)
    bench.np_rate = 1.0
    bench.bring_up(hdr=(4, 3, 5), data=(1000, 0, 1000))
    await bench.run(5)
    for fc_class, count in ((FC_POSTED, 4), (FC_NONPOSTED, 3), (FC_COMPLETION, 5)):
        # Quiet now, so the limit can be set exactly count headers ahead
        consumed = bench.credits.consumed[fc_class]
        bench.update(fc_class, 0, (consumed[0] + count) % 256, (consumed[1] + 1500) % 4096)
        before = dict(bench.sent)
        # Reads and completions are queued before the writes, so they need not wait for them
        for _ in range(10):
            bench.host_read()
            bench.completions("ib_cpl", count=1, ro=False)
        for _ in range(300):
            await bench.cycle()
            if not (bench.np_pending or bench.reserve_pending["ib_cpl"]
                    or bench.streams["ib_cpl"].tlps):
                break
        assert not bench.np_pending and not bench.streams["ib_cpl"].tlps
        for _ in range(10):
            bench.host_write(tlps=1, length=4)
        for cycle in range(400):
            other = (fc_class + 1 + cycle % 2) % 3
            if not bench.updates:
                bench.raise_limit(other, 8, 64)
            await bench.cycle()
        assert bench.sent[fc_class] - before[fc_class] == count, (fc_class, bench.sent, before)
        for other in range(3):
            if other != fc_class:
                assert bench.sent[other] - before[other] == 10, (other, bench.sent, before)
        bench.raise_limit(fc_class, 3, 0)
        await bench.run(100)
        assert bench.sent[fc_class] - before[fc_class] == count + 3, (fc_class, bench.sent)
        await bench.drain(3000)
        assert bench.sent[fc_class] - before[fc_class] == 10


@cocotb.test()
async def credit_stall(dut):
    """A head without credits for the programmed limit raises exactly one pulse."""
    bench = await make_bench(dut, 45)
    bench.ready_rate = 1.0
    bench.np_rate = 1.0
    limit = 40
    bench.stall_cycles = limit
    bench.bring_up(hdr=(8, 1, 0), data=(100, 0, 0))
    await bench.run(5)
    bench.host_read()
    await bench.run(20)
    assert bench.sent[FC_NONPOSTED] == 1 and not bench.stall_pulses
    bench.host_read()
    start = bench.cycle_count
    await bench.run(limit + 40)
    assert len(bench.stall_pulses) == 1, bench.stall_pulses
    delay = bench.stall_pulses[0] - start
    assert limit <= delay <= limit + 6, f"pulse {delay} cycles after the push, limit {limit}"

    # Credits before the limit: no pulse
    bench.raise_limit(FC_NONPOSTED, 1, 0)
    await bench.run(10)
    assert bench.sent[FC_NONPOSTED] == 2
    bench.host_read()
    await bench.run(limit - 10)
    bench.raise_limit(FC_NONPOSTED, 1, 0)
    await bench.run(30)
    assert bench.sent[FC_NONPOSTED] == 3 and len(bench.stall_pulses) == 1, bench.stall_pulses

    # Limit 0 turns the check off
    bench.stall_cycles = 0
    bench.host_read()
    await bench.run(300)
    assert len(bench.stall_pulses) == 1, bench.stall_pulses
    await bench.drain(500)


@cocotb.test()
async def containment_discard(dut):
    """Contained: nothing sent, every source taken at full rate, dropped numbers retire."""
    bench = await make_bench(dut, 46)
    bench.bring_up(hdr=(2, 2, 4), data=(40, 0, 0))
    for _ in range(300):
        bench.random_traffic(ALL_RATES)
        await bench.cycle()
    assert bench.outstanding, "no posted write waiting when containment starts"

    # Contain, keep every source busy and check that each one is taken every cycle
    bench.contained = 1
    bench.np_rate = 1.0
    bench.current = None
    for stream in bench.streams.values():
        stream.gap = 0.0
    for cycle in range(300):
        if cycle < 200:
            bench.random_traffic({key: 3 * rate for key, rate in ALL_RATES.items()})
        await bench.cycle()
        for name in STREAMS:
            if int(getattr(dut, f"{name}_valid_i").value):
                assert int(getattr(dut, f"{name}_ready_o").value), f"{name} held while contained"
        if bench.np_pending:
            assert int(dut.np_ready_o.value), "host NP queue full while contained"
    assert not any(stream.tlps for stream in bench.streams.values()) and not bench.bursts, \
        "a source was held"
    assert not bench.np_pending and not any(bench.reserve_pending.values())
    await bench.run(8)
    seq = int(dut.posted_seq_o.value)
    sent = int(dut.posted_sent_seq_o.value)
    assert seq == sent, f"posted counts {seq:016x} not retired {sent:016x}"
    assert int(dut.queues_empty_o.value), "queues not empty after the discard"
    assert (seq & 0xFFFFFFFF) == bench.taken[HOST] and seq >> 32 == bench.taken[PEER]

    # Everything that was queued is gone and every reserved line is back
    bench.outstanding.clear()
    for queue in bench.expected.values():
        queue.clear()
    for queue in bench.consumes.values():
        queue.clear()
    bench.reserved = {"ib_cpl": [0, 0], "peer_cpl": [0, 0]}
    bench.held_before = 0
    bench.contained = 0
    bench.tx_after_contain = 0
    bench.completions("ib_cpl", count=FULL_TLPS, ro=False, length=FULL_DWS)
    bench.completions("peer_cpl", count=FULL_TLPS, ro=False, length=FULL_DWS)
    await bench.run(2)
    assert not bench.reserve_pending["peer_cpl"], "whole buffer not granted after the discard"
    assert len(bench.reserve_pending["ib_cpl"]) == FULL_TLPS - 2, \
        "inbound completions not granted one a cycle after the discard"

    # Released: writes, reads and completions flow again in order
    for _ in range(1500):
        bench.random_traffic(ALL_RATES)
        await bench.cycle()
    await bench.drain(6000)
    await bench.run(4)
    assert int(dut.queues_empty_o.value), "queues not empty after the drain"


@cocotb.test()
async def weighted_sources(dut):
    """Host and peer posted streams share the link by their weights."""
    bench = await make_bench(dut, 47)
    bench.ready_rate = 1.0
    for stream in bench.streams.values():
        stream.gap = 0.0
    bench.weights = (3, 1)
    bench.bring_up(hdr=(0, 0, 0), data=(0, 0, 0))
    counted = None
    for cycle in range(2000):
        if len(bench.streams["posted"].tlps) < 2:
            bench.host_write(tlps=1, length=BEAT_DWS)
        if len(bench.streams["peer_posted"].tlps) < 2:
            bench.peer_write(length=BEAT_DWS)
        await bench.cycle()
        if cycle == 200:
            counted = dict(bench.sent_source)
    host = bench.sent_source[(FC_POSTED, HOST)] - counted[(FC_POSTED, HOST)]
    peer = bench.sent_source[(FC_POSTED, PEER)] - counted[(FC_POSTED, PEER)]
    share = host / (host + peer)
    dut._log.info("host %d, peer %d, host share %.3f for weights 3:1", host, peer, share)
    assert host + peer >= 1700 and 0.74 <= share <= 0.76, (host, peer)
    await bench.drain(1000)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with TLPs queued and in flight, then every input taken in the first cycle after."""
    bench = await make_bench(dut, 48)
    for _ in range(2):
        bench.bring_up()
        for _ in range(400):
            bench.random_traffic(ALL_RATES)
            await bench.cycle()
        await RisingEdge(dut.clk_i)
        await reset(bench)
        bench.np_rate = 1.0
        bench.host_read()
        bench.peer_write()
        bench.completions("ib_cpl", count=1)
        for stream in bench.streams.values():
            stream.gap = 0.0
        bench.drive()
        await ReadOnly()
        assert int(dut.np_ready_o.value), "NP push refused in the first cycle after reset"
        assert int(dut.peer_posted_ready_o.value), "peer write refused after reset"
        assert int(dut.ib_cpl_grant_o.value), "reservation refused after reset"
        bench.check()
        bench.cycle_count += 1
        bench.np_rate = 0.7
        bench.bring_up()
        await bench.drain(2000)
        await bench.run(4)
        assert int(dut.queues_empty_o.value), "queues not empty after the drain"


@cocotb.test()
async def containment_cut(dut):
    """Containment cuts TLPs whose sources then pause; after release the rest is dropped."""
    bench = await make_bench(dut, 49)
    bench.ready_rate = 1.0
    for stream in bench.streams.values():
        stream.gap = 0.0
    bench.bring_up(hdr=(0, 0, 0), data=(0, 0, 0))
    await bench.run(5)

    # Host writes and both completion streams give two beats of a long TLP and then pause.
    # The peer write waits whole behind the host's packet lock at the posted merge.
    cut = ("posted", "ib_cpl", "peer_cpl")
    for name in cut:
        bench.streams[name].budget = 2
    bench.streams["peer_posted"].budget = 0
    bench.host_write(tlps=1, length=BEAT_DWS * MAX_TLP_BEATS)
    bench.peer_write(length=BEAT_DWS * MAX_TLP_BEATS)
    bench.completions("ib_cpl", count=1, ro=False, length=4 * BEAT_DWS)
    bench.completions("peer_cpl", count=1, ro=False, length=4 * BEAT_DWS)
    for _ in range(40):
        await bench.cycle()
        if all(bench.streams[name].budget == 0 for name in cut):
            break
    assert all(bench.streams[name].budget == 0 for name in cut), \
        f"streams did not start: { {name: bench.streams[name].budget for name in cut} }"
    records = [bench.streams[name].tlps[0] for name in cut]

    # Contained while no source offers a beat
    bench.contained = 1
    bench.current = None
    await bench.run(6)
    bench.contained = 0
    bench.tx_after_contain = 0
    for record in records:
        queue = bench.expected[(record["fc_class"], record["source"])]
        if record in queue:
            queue.remove(record)
        bench.outstanding.pop((record["source"], record.get("number")), None)
    for queue in bench.consumes.values():
        queue.clear()
    bench.reserved = {"ib_cpl": [0, 0], "peer_cpl": [0, 0]}
    bench.held_before = 0

    # The rest of each cut TLP is dropped, and every source flows again
    for name in cut + ("peer_posted",):
        bench.streams[name].budget = None
    for _ in range(600):
        bench.random_traffic(ALL_RATES)
        await bench.cycle()
    await bench.drain(4000)
    await bench.run(4)
    assert all(record["next"] == len(record["beats"]) for record in records)
    assert min(bench.sent_source[(c, s)] for c in (FC_POSTED, FC_COMPLETION)
               for s in (HOST, PEER)) > 5, bench.sent_source
    assert int(dut.queues_empty_o.value), "queues not empty after the drain"


@cocotb.test()
async def reservation_unused(dut):
    """The part of a peer reservation that is never sent comes back through the unused port.
    The inbound engine sends everything it reserves, so its unused input is tied off."""
    bench = await make_bench(dut, 50)
    bench.ready_rate = 1.0
    for stream in bench.streams.values():
        stream.gap = 0.0
    bench.bring_up(hdr=(0, 0, 0), data=(0, 0, 0))
    await bench.run(5)
    count = FULL_TLPS
    bench.completions("peer_cpl", count=count, ro=True, length=FULL_DWS)
    await bench.run(2)
    assert not any(bench.reserve_pending.values()), "a whole-buffer reservation was refused"

    # Half of each is sent, the rest returned, and a second whole-buffer group then fits
    for name in ("peer_cpl",):
        stream = bench.streams[name]
        kept = list(stream.tlps)[:count // 2]
        returned = list(stream.tlps)[count // 2:]
        assert all(record["next"] == 0 for record in returned)
        stream.tlps = deque(kept)
        bench.unused_now[name] = (sum(record["dws"] for record in returned), len(returned))
        bench.completions(name, count=count, ro=True, length=FULL_DWS)
    for _ in range(600):
        await bench.cycle()
        if not any(bench.reserve_pending.values()):
            break
    assert not any(bench.reserve_pending.values()), "returned reservation never freed"
    await bench.drain(2000)
    assert bench.sent[FC_COMPLETION] == count // 2 + count, bench.sent


@cocotb.test()
async def completion_grant_registered(dut):
    """Both completion grants leave flops. The host's grant is up with nothing shown, takes
    one completion a cycle while the held bound of the cycle before leaves room for two of
    128 DWs, and then holds the rest. A peer request is granted one cycle after it is shown."""
    bench = await make_bench(dut, 51)
    bench.ready_rate = 0.0
    for stream in bench.streams.values():
        stream.gap = 0.0
    bench.bring_up(hdr=(0, 0, 0), data=(0, 0, 0))
    await bench.run(5)
    assert int(dut.ib_cpl_grant_o.value), "host grant low with nothing reserved"
    assert not int(dut.peer_cpl_grant_o.value), "peer grant high with nothing shown"

    # Host completions of 48 DWs with nothing leaving on the link: the rule gives the count
    dws = 48
    lines = dws // BEAT_DWS + 1
    expected = sum(1 for n in range(CPL_LINES) if max(n - 1, 0) * lines <= HOST_ROOM)
    bench.completions("ib_cpl", count=CPL_LINES, ro=True, length=dws)
    taken = []
    for cycle in range(CPL_LINES + 10):
        await bench.cycle()
        if int(dut.ib_cpl_reserve_valid_i.value) and int(dut.ib_cpl_grant_o.value):
            taken.append(cycle)
    # Beats that move on toward the transmit register free their lines, which lets at most
    # one more completion in than the count from the link side
    assert expected <= len(taken) <= expected + 1, \
        f"{len(taken)} host completions taken, {expected} expected"
    assert taken == list(range(taken[0], taken[0] + len(taken))), "host takes not back to back"

    # A whole-buffer peer reservation: compared in its first cycle, granted in its second
    bench.completions("peer_cpl", count=FULL_TLPS, ro=True, length=FULL_DWS)
    grants = []
    for _ in range(3):
        await bench.cycle()
        grants.append(int(dut.peer_cpl_grant_o.value))
    assert grants == [0, 1, 0], f"peer grant in the first three cycles {grants}"
    bench.completions("peer_cpl", count=1, ro=True, length=1)
    await bench.run(4)
    assert len(bench.reserve_pending["peer_cpl"]) == 1, "peer request granted into a full buffer"

    bench.ready_rate = 1.0
    await bench.drain(4000)
