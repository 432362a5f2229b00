"""NP queue, transmit arbiter and credit manager together against the ordering and credit model."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from bench_util import pulse_reset, start_clock
from link_model import (FC_COMPLETION, FC_NONPOSTED, FC_POSTED, CreditModel, data_credits,
                        hdr_to_int)
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

BEAT_DWS = 16


class Stream:
    """Source of whole TLPs on a valid/ready beat stream, with gaps inside and between TLPs."""

    def __init__(self, dut, prefix, rng):
        self.dut = dut
        self.prefix = prefix
        self.rng = rng
        self.tlps = deque()
        self.beat = None
        self.gap = 0.2

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def drive(self):
        if self.beat is None and self.tlps and self.rng.random() >= self.gap:
            self.beat = self.tlps[0]["beats"][self.tlps[0]["next"]]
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

    def sampled(self):
        """After ReadOnly: drop the beat that was taken."""
        if self.beat is not None and int(self.signal("ready_o").value):
            tlp = self.tlps[0]
            tlp["next"] += 1
            if tlp["next"] == len(tlp["beats"]):
                self.tlps.popleft()
            self.beat = None

    def head_sop(self):
        return self.beat is not None and self.beat[2]


def beats_of(rng, hdr, length):
    beats = []
    left = length
    while True:
        count = min(left, BEAT_DWS)
        data = rng.getrandbits(32 * count) if count else 0
        left -= count
        beats.append((hdr, data, int(not beats), int(left == 0), count))
        if left == 0:
            return beats


class TxBench:
    def __init__(self, top, rng):
        self.top = top
        self.dut = getattr(top, "u_tx_path")
        self.rng = rng
        self.model = CreditModel()
        self.posted = Stream(self.dut, "posted", rng)
        self.cpl = Stream(self.dut, "cpl", rng)
        self.np_pending = deque()
        self.np_queue = deque()
        self.expected = {FC_POSTED: deque(), FC_NONPOSTED: deque(), FC_COMPLETION: deque()}
        self.sent = {FC_POSTED: 0, FC_NONPOSTED: 0, FC_COMPLETION: 0}
        self.posted_seq = 0
        self.posted_sent = 0
        self.serial = 0
        self.current = None
        self.link_up = 0
        self.ready_rate = 0.8
        self.np_rate = 0.7
        self.updates = deque()
        self.last_class = FC_COMPLETION

    def idle(self):
        dut = self.dut
        for name in ("link_up_i", "update_valid_i", "update_init_i", "update_class_i",
                     "update_hdr_i", "update_data_i", "np_valid_i", "np_hdr_i", "np_data_i",
                     "posted_seq_i",
                     "posted_sent_seq_i", "posted_valid_i", "cpl_valid_i", "tx_ready_i"):
            getattr(dut, name).value = 0

    async def reset(self):
        self.idle()
        await pulse_reset(self.top)
        self.model = CreditModel()
        self.posted.tlps.clear()
        self.posted.beat = None
        self.cpl.tlps.clear()
        self.cpl.beat = None
        self.np_pending.clear()
        self.np_queue.clear()
        for queue in self.expected.values():
            queue.clear()
        self.posted_seq = self.posted_sent = 0
        self.current = None
        self.link_up = 0
        self.updates.clear()
        self.last_class = FC_COMPLETION

    # Traffic
    def next_serial(self):
        self.serial = (self.serial + 1) % 1024
        return self.serial

    def add_np(self):
        tlp = Tlp()
        tlp.fmt_type = self.rng.choice((TlpType.MEM_READ, TlpType.MEM_READ_64, TlpType.CFG_READ_1,
                                        TlpType.CFG_WRITE_0))
        tlp.requester_id = PcieId(0, 1, 0)
        tlp.tag = self.next_serial()
        data = None
        if tlp.fmt_type == TlpType.CFG_WRITE_0:
            tlp.dest_id = PcieId(1, 0, 0)
            tlp.address = 4 * self.rng.randrange(1024)
            tlp.first_be = 0xF
            tlp.length = 1
            data = self.rng.getrandbits(32)
        else:
            tlp.set_addr_be(self.rng.randrange(1 << 30) << 2, 4 * self.rng.randrange(1, 64))
        if tlp.fmt_type == TlpType.MEM_READ_64:
            tlp.address |= 1 << 40
        self.np_pending.append((hdr_to_int(tlp.pack_header()), data))

    def add_posted(self):
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_WRITE
        tlp.requester_id = PcieId(0, 0, 0)
        tlp.tag = self.next_serial()
        length = self.rng.choice((1, 16, 32, self.rng.randrange(1, 129)))
        tlp.set_addr_be(self.rng.randrange(1 << 28) << 2, 4 * length)
        hdr = hdr_to_int(tlp.pack_header())
        entry = dict(beats=beats_of(self.rng, hdr, length), next=0,
                     credits=data_credits(True, length & 0x3FF))
        self.posted.tlps.append(entry)
        self.expected[FC_POSTED].append(entry)
        self.posted_seq = (self.posted_seq + 1) % (1 << 32)

    def add_cpl(self):
        tlp = Tlp()
        tlp.fmt_type = TlpType.CPL_DATA
        tlp.completer_id = PcieId(0, 0, 0)
        tlp.requester_id = PcieId(3, 0, 0)
        tlp.tag = self.next_serial()
        length = self.rng.choice((1, 16, self.rng.randrange(1, 33)))
        tlp.length = length
        tlp.byte_count = 4 * length
        hdr = hdr_to_int(tlp.pack_header())
        entry = dict(beats=beats_of(self.rng, hdr, length), next=0,
                     credits=data_credits(True, length))
        self.cpl.tlps.append(entry)
        self.expected[FC_COMPLETION].append(entry)

    def update(self, fc_class, init, hdr, data):
        self.updates.append((fc_class, init, hdr, data))

    def raise_limit(self, fc_class, hdr_step, data_step):
        """UpdateFC as a partner sends it: never more than half the counter ahead."""
        model = self.model
        raised = []
        for part, (modulus, step) in enumerate(((256, hdr_step), (4096, data_step))):
            limit = model.limit[fc_class][part]
            room = modulus // 2 - (limit - model.consumed[fc_class][part]) % modulus
            raised.append((limit + max(0, min(step, room))) % modulus)
        self.update(fc_class, 0, *raised)

    # One cycle
    def drive(self):
        dut, rng = self.dut, self.rng
        dut.link_up_i.value = self.link_up
        self.posted.drive()
        self.cpl.drive()
        self.np_push = None
        # Like the read engine, push only into a free slot
        if self.np_pending and int(dut.np_ready_o.value) and rng.random() < self.np_rate:
            self.np_push = self.np_pending[0]
            dut.np_valid_i.value = 1
            dut.np_hdr_i.value = self.np_push[0]
            dut.np_data_i.value = self.np_push[1] or 0
        else:
            dut.np_valid_i.value = 0
        dut.posted_seq_i.value = self.posted_seq
        dut.posted_sent_seq_i.value = self.posted_sent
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

    def check(self):
        dut, model = self.dut, self.model

        # NP queue head: FIFO order, shown exactly when its posted barrier is met
        head = self.np_queue[0] if self.np_queue else None
        barrier_met = head is not None and (self.posted_sent - head["barrier"]) % (1 << 32) < (1 << 31)
        assert int(dut.head_valid_o.value) == int(barrier_met), \
            f"NP head valid {int(dut.head_valid_o.value)}, model {barrier_met}"
        if barrier_met:
            assert int(dut.head_hdr_o.value) == head["hdr"][0]
        if int(dut.head_valid_o.value) and int(dut.head_ready_o.value):
            entry = self.np_queue.popleft()
            hdr, data = entry["hdr"]
            beat = (hdr, None, 1, 1, 0) if data is None else (hdr, data, 1, 1, 1)
            self.expected[FC_NONPOSTED].append(
                dict(beats=[beat], next=0, credits=0 if data is None else 1))

        # Pick: credits and round-robin from the class after the last pick
        if int(dut.consume_valid_o.value):
            fc_class = int(dut.consume_class_o.value)
            queue = self.expected[fc_class]
            if fc_class == FC_NONPOSTED:
                picked = queue[-1]
            else:
                picked = next(entry for entry in queue if entry["next"] == 0)
            data = int(dut.consume_data_o.value)
            assert data == picked["credits"], f"class {fc_class} consumed {data}"
            assert model.fits(fc_class, 1, data), f"class {fc_class} sent beyond its credits"
            ok = int(dut.tx_ok_o.value)
            eligible = [int(self.posted.head_sop()) and ok & 1,
                        int(dut.head_valid_o.value) and ok >> 1 & 1,
                        int(self.cpl.head_sop()) and ok >> 2 & 1]
            order = [(self.last_class + step) % 3 for step in (1, 2, 3)]
            first = next(c for c in order if eligible[c])
            assert fc_class == first, \
                f"class {fc_class} picked, {first} was next after {self.last_class}: {eligible}"
            self.last_class = fc_class
            model.consume(fc_class, data)
            picked["picked"] = True

        # Transmit stream: whole TLPs, each class in order, beats exactly as given
        if int(dut.tx_valid_o.value) and int(dut.tx_ready_i.value):
            beat = (int(dut.tx_hdr_o.value), int(dut.tx_data_o.value), int(dut.tx_sop_o.value),
                    int(dut.tx_eop_o.value), int(dut.tx_dw_count_o.value))
            if self.current is None:
                assert beat[2], "TLP does not start with sop"
                matches = [c for c, queue in self.expected.items()
                           if queue and queue[0]["beats"][0][0] == beat[0]]
                assert len(matches) == 1, f"sop header {beat[0]:032x} is no class head"
                self.current = (matches[0], self.expected[matches[0]].popleft(), 0)
                assert self.current[1].get("picked") or matches[0] == FC_NONPOSTED
            fc_class, entry, index = self.current
            want = entry["beats"][index]
            assert beat[0] == want[0] or not beat[2]
            assert beat[2:] == want[2:], f"beat framing {beat[2:]} expected {want[2:]}"
            if want[1] is not None:
                mask = (1 << (32 * want[4])) - 1
                assert beat[1] & mask == want[1], "payload"
            if beat[3]:
                self.current = None
                self.sent[fc_class] += 1
                if fc_class == FC_POSTED:
                    self.posted_sent = (self.posted_sent + 1) % (1 << 32)
            else:
                self.current = (fc_class, entry, index + 1)

        # Pushes and credit updates take effect at the edge
        if self.np_push is not None and int(dut.np_ready_o.value):
            self.np_queue.append(dict(hdr=self.np_pending.popleft(), barrier=self.posted_seq))
        self.posted.sampled()
        self.cpl.sampled()
        if self.update_now:
            model.update(*self.update_now)

    async def cycle(self, wait=True):
        if wait:
            await FallingEdge(self.top.clk_i)
        self.drive()
        await ReadOnly()
        self.check()

    async def bring_up(self, hdr=(20, 20, 0), data=(300, 0, 0)):
        for fc_class in (FC_POSTED, FC_NONPOSTED, FC_COMPLETION):
            self.update(fc_class, 1, hdr[fc_class], data[fc_class])
        self.link_up = 1

    def pending(self):
        return (self.np_pending or self.np_queue or self.posted.tlps or self.cpl.tlps
                or any(self.expected.values()) or self.current is not None)

    async def drain(self, limit):
        self.ready_rate = 1.0
        for fc_class in (FC_POSTED, FC_NONPOSTED, FC_COMPLETION):
            self.raise_limit(fc_class, 100, 1500)
        for _ in range(limit):
            await self.cycle()
            if not self.pending():
                return
            if not self.updates and self.rng.random() < 0.05:
                for fc_class in (FC_POSTED, FC_NONPOSTED):
                    self.raise_limit(fc_class, 60, 1500)
        raise AssertionError(f"not drained: sent {self.sent}")


async def make_bench(top, seed):
    await start_clock(top)
    bench = TxBench(top, random.Random(seed))
    await bench.reset()
    return bench


@cocotb.test()
async def credits_withheld(dut):
    """NP credits run out, reads wait, then an UpdateFC lets exactly that many more go."""
    bench = await make_bench(dut, 31)
    dut = bench.dut
    await bench.bring_up(hdr=(4, 3, 0), data=(40, 0, 0))
    for _ in range(12):
        bench.add_np()
    for _ in range(40):
        await bench.cycle()
    for _ in range(6):
        bench.add_posted()
    for _ in range(110):
        await bench.cycle()
    assert bench.sent[FC_NONPOSTED] == 3, bench.sent
    assert bench.sent[FC_POSTED] <= 4
    held = bench.sent[FC_POSTED]
    bench.raise_limit(FC_NONPOSTED, 5, 0)
    for _ in range(100):
        await bench.cycle()
    assert bench.sent[FC_NONPOSTED] == 8, bench.sent
    assert bench.sent[FC_POSTED] == held
    await bench.drain(2000)
    assert bench.sent[FC_NONPOSTED] == 12 and bench.sent[FC_POSTED] == 6


@cocotb.test()
async def posted_barrier(dut):
    """Reads queued behind writes leave only once those writes have left."""
    bench = await make_bench(dut, 32)
    dut = bench.dut
    await bench.bring_up(hdr=(2, 50, 0), data=(600, 0, 0))
    for _ in range(4):
        bench.add_posted()
    for _ in range(6):
        bench.add_np()
    for _ in range(60):
        await bench.cycle()
    assert bench.sent[FC_NONPOSTED] == 0, "read passed a blocked write"
    await bench.drain(2000)


@cocotb.test()
async def random_traffic(dut):
    """All three classes, random credits, gaps and tx back-pressure."""
    bench = await make_bench(dut, 33)
    dut = bench.dut
    await bench.bring_up(hdr=(10, 6, 0), data=(100, 0, 0))
    for _ in range(4000):
        roll = bench.rng.random()
        if roll < 0.04:
            bench.add_posted()
        elif roll < 0.12:
            bench.add_np()
        elif roll < 0.14:
            bench.add_cpl()
        if not bench.updates and bench.rng.random() < 0.05:
            bench.raise_limit(bench.rng.randrange(2), bench.rng.randrange(4),
                              bench.rng.randrange(64))
        await bench.cycle()
    await bench.drain(5000)
    dut._log.info("sent %s", bench.sent)
    assert min(bench.sent.values()) > 50


@cocotb.test()
async def reset_in_traffic(dut):
    """Block reset with TLPs in flight, then a read pushed in the first cycle after reset."""
    bench = await make_bench(dut, 34)
    dut = bench.dut
    for _ in range(2):
        await bench.bring_up()
        for _ in range(300):
            if bench.rng.random() < 0.2:
                bench.add_np()
            if bench.rng.random() < 0.05:
                bench.add_posted()
            await bench.cycle()
        await RisingEdge(bench.top.clk_i)
        await bench.reset()
        bench.add_np()
        bench.np_rate = 1.0
        await bench.cycle(wait=False)
        assert int(dut.np_valid_i.value) and int(dut.np_ready_o.value), \
            "push refused in the first cycle after reset"
        bench.np_rate = 0.7
        await bench.bring_up()
        await bench.drain(500)
