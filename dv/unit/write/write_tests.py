"""tcl_ob_write against the write model: TLPs, B, posted numbers and configuration records."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tlp_codec import Beat, beats_to_tlp, header_int
from write_model import (BURST_FIXED, BURST_INCR, BURST_WRAP, REQ_CFG0, REQ_CFG1, REQ_MEM,
                         RESP_OKAY, RESP_SLVERR, cfg_record, expected_tlps)

DATA_BITS = int(os.environ.get("TCL_WRITE_DATA_BITS", "512"))
BUS_BYTES = DATA_BITS // 8
MAX_SIZE = BUS_BYTES.bit_length() - 1
ROWS = 256
REQUESTER_ID = 0x0A10

# Every input but the clock and reset, and every output, for the same-cycle probe
PROBED_INPUTS = ("wr_req_valid_i", "wr_req_id_i", "wr_req_addr_i", "wr_req_len_i",
                 "wr_req_size_i", "wr_req_burst_i", "wr_req_kind_i", "wr_data_valid_i",
                 "wr_data_data_i", "wr_data_strb_i", "wr_data_last_i", "wr_resp_ready_i",
                 "cfg_wr_ready_i", "cfg_wr_done_valid_i", "cfg_wr_done_id_i",
                 "cfg_wr_done_resp_i", "posted_ready_i", "contained_i", "max_payload_i",
                 "requester_id_i")
OUTPUTS = ("wr_req_ready_o", "wr_data_ready_o", "wr_resp_valid_o", "wr_resp_id_o",
           "wr_resp_resp_o", "wr_resp_ecam_o", "cfg_wr_valid_o", "cfg_wr_id_o", "cfg_wr_addr_o",
           "cfg_wr_kind_o", "cfg_wr_first_be_o", "cfg_wr_data_o", "cfg_wr_done_ready_o",
           "posted_valid_o", "posted_hdr_o", "posted_data_o", "posted_sop_o", "posted_eop_o",
           "posted_dw_count_o", "posted_seq_last_o", "posted_take_o", "idle_o")


def width(handle):
    try:
        return len(handle)
    except TypeError:
        return 1


def full_strobe(address, size):
    """Strobes of exactly the bytes a beat carries."""
    nbytes = 1 << size
    start = address % BUS_BYTES
    stop = (address & ~(nbytes - 1)) % BUS_BYTES + nbytes
    return ((1 << stop) - 1) & ~((1 << start) - 1)


def make_beats(rng, request, strobes="full"):
    """W beats with random data; strobes full, random, sparse, zero or mixed."""
    from write_model import beat_addresses
    beats = []
    addresses = beat_addresses(request["addr"], request["len"], request["size"], request["burst"])
    for address in addresses:
        lanes = full_strobe(address, request["size"])
        data = rng.getrandbits(DATA_BITS)
        mode = strobes if strobes != "mixed" else rng.choice(
            ("full", "full", "random", "sparse", "zero", "holes"))
        if mode == "full":
            strb = lanes
        elif mode == "random":
            strb = rng.getrandbits(BUS_BYTES) & lanes
        elif mode == "sparse":
            strb = 0
            for _ in range(rng.randrange(1, 4)):
                strb |= 1 << rng.randrange(BUS_BYTES)
            strb &= lanes
        elif mode == "holes":
            strb = lanes
            for _ in range(rng.randrange(1, 3)):
                strb &= ~(1 << rng.randrange(BUS_BYTES))
        else:
            strb = 0
        # Strobes outside the beat's bytes are ignored by the engine
        if rng.random() < 0.1:
            strb |= rng.getrandbits(BUS_BYTES) & ~lanes
        beats.append((data, strb))
    return beats


def random_request(rng, id_bits=8, kinds=True):
    """One legal AXI4 write burst as the front end passes it on."""
    if kinds and rng.random() < 0.05:
        size = rng.randrange(3)
        addr = (rng.randrange(1 << 28) & ~((1 << size) - 1))
        return dict(id=rng.randrange(1 << id_bits), addr=addr, len=0, size=size,
                    burst=BURST_INCR, kind=rng.choice((REQ_CFG0, REQ_CFG1)))
    size = rng.randrange(MAX_SIZE + 1)
    burst = rng.choice((BURST_INCR, BURST_INCR, BURST_INCR, BURST_WRAP, BURST_FIXED))
    high = rng.choice((0, 0, rng.randrange(1, 1 << 32)))
    if burst == BURST_WRAP:
        length = rng.choice((1, 3, 7, 15))
        addr = (high << 32) | (rng.randrange(1 << 32) & ~((1 << size) - 1))
    else:
        length = rng.choice((0, 1, 3, 7, rng.randrange(16), rng.randrange(64), rng.randrange(256)))
        addr = (high << 32) | rng.randrange(1 << 32)
        if rng.random() < 0.3:
            addr = (addr & ~0xFFF) | (0x1000 - rng.randrange(1, 300))
        if burst == BURST_INCR:
            # An INCR burst never crosses 4 KB
            nbytes = 1 << size
            room = (0x1000 - (addr & 0xFFF) + (addr & (nbytes - 1))) // nbytes
            length = min(length, room - 1)
    return dict(id=rng.randrange(1 << id_bits), addr=addr, len=length, size=size, burst=burst,
                kind=REQ_MEM)


def cfg_request(rng, base):
    """One ECAM write of up to four bytes at a random offset of a 4 KB function space."""
    size = rng.randrange(3)
    offset = rng.randrange(0x1000) & ~((1 << size) - 1)
    return dict(id=rng.randrange(256), addr=base | offset, len=0, size=size, burst=BURST_INCR,
                kind=rng.choice((REQ_CFG0, REQ_CFG1)))


class WriteBench:
    def __init__(self, top, rng):
        self.top = top
        self.rng = rng
        self.requests = deque()
        self.w_beats = deque()
        self.expected_tlps = deque()
        self.expected_b = deque()
        self.expected_cfg = deque()
        self.cfg_done = deque()
        self.cfg_b = deque()
        self.beats = []
        self.tlp_count = 0
        self.payload_bytes = 0
        self.b_count = 0
        self.takes = 0
        self.takes_needed = deque()
        self.seq_lasts = 0
        self.cycle_count = 0
        self.aw_gap = 0.2
        self.w_gap = 0.2
        self.posted_stall = 0.2
        self.b_stall = 0.2
        self.cfg_stall = 0.3
        self.contained = 0
        self.contained_previous = 0
        self.b_held = False
        self.b_slverr = 0
        self.aw_offer = False
        self.w_offer = False
        self.done_offer = False
        self.posted_beats_seen = 0
        self.nonempty_bursts = 0
        self.w_kinds = deque()
        self.last_w_cycles = deque()
        self.b_latency_max = 0

    def idle(self):
        top = self.top
        for name in ("wr_req_valid_i", "wr_req_id_i", "wr_req_addr_i", "wr_req_len_i",
                     "wr_req_size_i", "wr_req_burst_i", "wr_req_kind_i", "wr_data_valid_i",
                     "wr_data_data_i", "wr_data_strb_i", "wr_data_last_i", "wr_resp_ready_i",
                     "cfg_wr_ready_i", "cfg_wr_done_valid_i", "cfg_wr_done_id_i",
                     "cfg_wr_done_resp_i", "posted_ready_i", "contained_i"):
            getattr(top, name).value = 0
        top.max_payload_i.value = 0
        top.requester_id_i.value = REQUESTER_ID

    def add(self, request, beats, mps_code=0):
        request = dict(request)
        request["mps"] = mps_code
        self.requests.append((request, beats))

    def drive(self):
        top, rng = self.top, self.rng
        if self.requests and (self.aw_offer or rng.random() >= self.aw_gap):
            request, _ = self.requests[0]
            self.aw_offer = True
            top.wr_req_valid_i.value = 1
            top.wr_req_id_i.value = request["id"]
            top.wr_req_addr_i.value = request["addr"]
            top.wr_req_len_i.value = request["len"]
            top.wr_req_size_i.value = request["size"]
            top.wr_req_burst_i.value = request["burst"]
            top.wr_req_kind_i.value = request["kind"]
            top.max_payload_i.value = request["mps"]
        else:
            top.wr_req_valid_i.value = 0
            top.max_payload_i.value = rng.randrange(8)
        if self.w_beats and (self.w_offer or rng.random() >= self.w_gap):
            data, strb, last = self.w_beats[0]
            self.w_offer = True
            top.wr_data_valid_i.value = 1
            top.wr_data_data_i.value = data
            top.wr_data_strb_i.value = strb
            top.wr_data_last_i.value = last
        else:
            top.wr_data_valid_i.value = 0
        top.posted_ready_i.value = int(rng.random() >= self.posted_stall)
        top.wr_resp_ready_i.value = int(rng.random() >= self.b_stall)
        top.cfg_wr_ready_i.value = int(rng.random() >= self.cfg_stall)
        if self.cfg_done and (self.done_offer or (self.cfg_done[0][0] <= self.cycle_count)):
            _, cid, resp = self.cfg_done[0]
            self.done_offer = True
            top.cfg_wr_done_valid_i.value = 1
            top.cfg_wr_done_id_i.value = cid
            top.cfg_wr_done_resp_i.value = resp
        else:
            top.cfg_wr_done_valid_i.value = 0
        top.contained_i.value = self.contained

    def accept_request(self):
        request, beats = self.requests.popleft()
        self.aw_offer = False
        for index, (data, strb) in enumerate(beats):
            self.w_beats.append((data, strb, int(index == len(beats) - 1)))
        self.w_kinds.append(request["kind"])
        if request["kind"] == REQ_MEM:
            tlps = expected_tlps(request, beats, BUS_BYTES, 128 << min(request["mps"], 2),
                                 REQUESTER_ID)
            for index, tlp in enumerate(tlps):
                self.expected_tlps.append((tlp, index == len(tlps) - 1, request))
            if tlps:
                self.nonempty_bursts += 1
            self.takes_needed.append(self.nonempty_bursts)
            self.expected_b.append(request["id"])
        else:
            self.expected_cfg.append(cfg_record(request, beats[0], BUS_BYTES))

    def check(self):
        top = self.top
        self.cycle_count += 1
        if self.expected_tlps:
            assert not int(top.idle_o.value), "idle_o high with a TLP still to send"
        if int(top.wr_req_valid_i.value) and int(top.wr_req_ready_o.value):
            self.accept_request()
        if int(top.wr_data_valid_i.value) and int(top.wr_data_ready_o.value):
            _, _, last = self.w_beats.popleft()
            self.w_offer = False
            if last and self.w_kinds.popleft() == REQ_MEM:
                self.last_w_cycles.append(self.cycle_count)
        if int(top.posted_take_o.value):
            self.takes += 1
        if int(top.posted_valid_o.value) and int(top.posted_ready_i.value):
            self.take_beat()
        if int(top.cfg_wr_valid_o.value) and int(top.cfg_wr_ready_i.value):
            self.take_cfg()
        if int(top.cfg_wr_done_valid_i.value) and int(top.cfg_wr_done_ready_o.value):
            _, cid, resp = self.cfg_done.popleft()
            self.done_offer = False
            self.cfg_b.append((cid, resp))
        self.check_b()

    def check_b(self):
        top = self.top
        valid = int(top.wr_resp_valid_o.value)
        if valid and not self.b_held:
            # A B is loaded in the cycle before it is offered, with containment sampled then
            self.b_slverr = self.contained_previous
        self.b_held = valid and not int(top.wr_resp_ready_i.value)
        self.contained_previous = self.contained
        if valid and int(top.wr_resp_ready_i.value):
            bid = int(top.wr_resp_id_o.value)
            resp = int(top.wr_resp_resp_o.value)
            ecam = int(top.wr_resp_ecam_o.value)
            if ecam:
                assert self.cfg_b, f"configuration B for id {bid} with none answered"
                want_id, want_resp = self.cfg_b.popleft()
                if self.b_slverr:
                    want_resp = RESP_SLVERR
                assert (bid, resp) == (want_id, want_resp), \
                    f"configuration B {(bid, resp)} expected {(want_id, want_resp)}"
            else:
                assert self.expected_b, f"B for id {bid} with no burst accepted"
                want_id = self.expected_b.popleft()
                want_resp = RESP_SLVERR if self.b_slverr else RESP_OKAY
                assert (bid, resp) == (want_id, want_resp), \
                    f"B {(bid, resp)} expected {(want_id, want_resp)}"
                latency = self.cycle_count - self.last_w_cycles.popleft()
                self.b_latency_max = max(self.b_latency_max, latency)
                needed = self.takes_needed.popleft()
                assert self.takes >= needed, f"B before its posted number ({self.takes} < {needed})"
            self.b_count += 1

    def take_beat(self):
        top = self.top
        beat = Beat(int(top.posted_hdr_o.value), int(top.posted_data_o.value),
                    bool(int(top.posted_sop_o.value)), bool(int(top.posted_eop_o.value)),
                    int(top.posted_dw_count_o.value))
        self.posted_beats_seen += 1
        seq_last = int(top.posted_seq_last_o.value)
        if beat.sop:
            self.beats = []
            self.tlp_seq_last = seq_last
        assert seq_last == self.tlp_seq_last, "seq_last changes inside a TLP"
        self.beats.append(beat)
        if not beat.eop:
            assert beat.dw_count == DATA_BITS // 32, "short beat before eop"
            return
        got = beats_to_tlp(self.beats)
        assert self.expected_tlps, f"TLP nobody expects: {got}"
        want, last, request = self.expected_tlps.popleft()
        got_hdr = self.beats[0].hdr
        want_hdr = header_int(want.pack_header())
        assert got_hdr == want_hdr, \
            f"header {got_hdr:032x} expected {want_hdr:032x}: {got} vs {want} for {request}"
        assert bytes(got.data) == bytes(want.data), \
            f"payload differs for {want} of {request}: {bytes(got.data).hex()} vs " \
            f"{bytes(want.data).hex()}"
        assert seq_last == int(last), f"seq_last {seq_last} expected {int(last)} on {want}"
        if seq_last:
            self.seq_lasts += 1
            assert self.takes >= self.seq_lasts, "seq_last TLP before its posted number was taken"
        self.tlp_count += 1
        self.payload_bytes += 4 * want.length

    def take_cfg(self):
        top = self.top
        got = dict(id=int(top.cfg_wr_id_o.value), addr=int(top.cfg_wr_addr_o.value),
                   kind=int(top.cfg_wr_kind_o.value), first_be=int(top.cfg_wr_first_be_o.value),
                   data=int(top.cfg_wr_data_o.value))
        assert self.expected_cfg, f"configuration record nobody expects: {got}"
        want = self.expected_cfg.popleft()
        assert got == want, f"configuration record {got} expected {want}"
        resp = self.rng.choice((RESP_OKAY, RESP_OKAY, RESP_SLVERR))
        self.cfg_done.append((self.cycle_count + self.rng.randrange(1, 20), got["id"], resp))

    async def cycle(self):
        await FallingEdge(self.top.clk_i)
        self.drive()
        await ReadOnly()
        self.check()

    def outputs(self):
        return {name: getattr(self.top, name).value for name in OUTPUTS}

    async def probed_cycle(self):
        """A cycle in which the inputs are scrambled three times between the clock edges and then
        put back. No output may move with them."""
        top = self.top
        await FallingEdge(top.clk_i)
        self.drive()
        await Timer(100, unit="ps")
        driven = {name: getattr(top, name).value for name in PROBED_INPUTS}
        settled = self.outputs()
        for _ in range(3):
            for name in PROBED_INPUTS:
                handle = getattr(top, name)
                handle.value = self.rng.getrandbits(width(handle))
            top.wr_req_kind_i.value = self.rng.choice((REQ_MEM, REQ_CFG0, REQ_CFG1))
            await Timer(50, unit="ps")
            moved = [name for name, value in self.outputs().items() if value != settled[name]]
            assert not moved, f"{', '.join(moved)} follow the inputs within the cycle"
        for name, value in driven.items():
            getattr(top, name).value = value
        await Timer(50, unit="ps")
        await ReadOnly()
        assert self.outputs() == settled, "outputs differ once the inputs are put back"
        self.check()

    def busy(self):
        return (self.requests or self.w_beats or self.expected_tlps or self.expected_b
                or self.expected_cfg or self.cfg_done or self.cfg_b)

    async def run(self, limit):
        for _ in range(limit):
            await self.cycle()
            if not self.busy():
                await self.expect_idle()
                return
        raise AssertionError(
            f"stuck: {len(self.requests)} AW, {len(self.w_beats)} W, "
            f"{len(self.expected_tlps)} TLPs, {len(self.expected_b)} B, "
            f"{len(self.expected_cfg)} cfg, {len(self.cfg_b)} cfg B")

    async def expect_idle(self):
        """idle_o rises within a few cycles of the last TLP and B, and not before the last TLP."""
        for _ in range(4):
            if int(self.top.idle_o.value):
                return
            await self.cycle()
        raise AssertionError("idle_o low with every TLP sent and every B taken")

    def final_checks(self):
        assert self.takes == self.nonempty_bursts, \
            f"{self.takes} posted numbers taken for {self.nonempty_bursts} bursts with data"
        assert self.seq_lasts == self.takes


async def start(top, seed):
    top.rst_ni.value = 0
    top.clk_i.value = 0
    bench = WriteBench(top, random.Random(seed))
    bench.idle()
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(top.clk_i, 2, unit="ns").start(start_high=False))
    await reset(bench)
    return bench


async def reset(bench, cycles=3):
    top = bench.top
    await FallingEdge(top.clk_i)
    bench.idle()
    top.rst_ni.value = 0
    for _ in range(cycles):
        await RisingEdge(top.clk_i)
    await FallingEdge(top.clk_i)
    top.rst_ni.value = 1


def mem(addr, length, size, burst=BURST_INCR, rid=1):
    return dict(id=rid, addr=addr, len=length, size=size, burst=burst, kind=REQ_MEM)


@cocotb.test()
async def directed_bursts(dut):
    """Every burst type, size and alignment with full strobes, at MPS 128, 256 and 512."""
    bench = await start(dut, 21)
    rng = bench.rng
    cases = []
    for size in range(MAX_SIZE + 1):
        nbytes = 1 << size
        for length in (0, 1, 2, 7, 15, 255):
            if length * nbytes >= 4096 - 0x100:
                length = (4096 - 0x100) // nbytes - 1
            cases.append(mem(0x1000_0100, length, size))
            cases.append(mem(0x1000_0103, min(length, 40), size))
        for length in (1, 3, 7, 15):
            for beat in (0, 1, length):
                base = 0x2000_0000 + 0x4000 * size
                cases.append(mem(base + beat * nbytes, length, size, BURST_WRAP))
        cases.append(mem(0x3000_0005, 5, size, BURST_FIXED))
        cases.append(mem(0x3000_0040, 255, size, BURST_FIXED))
    cases.append(mem(0x0FC0, 0, MAX_SIZE))
    cases.append(mem(0xFFFF_FF00, 3, MAX_SIZE))
    cases.append(mem(0x1_0000_0000, 63, MAX_SIZE))
    cases.append(mem(0x1234_5678_9ABC_D000 - 0x1000 + 0xF00, 3, MAX_SIZE))
    cases.append(mem(0x4000_0000, 4096 // BUS_BYTES - 1, MAX_SIZE))
    cases.append(mem(0x4000_0FF3, 0, 0))
    for mps_code in (0, 1, 2):
        for case in cases:
            bench.add(case, make_beats(rng, case), mps_code)
    await bench.run(400000)
    bench.final_checks()
    dut._log.info("%d TLPs from %d bursts", bench.tlp_count, bench.b_count)


@cocotb.test()
async def sparse_strobes(dut):
    """Holes, lone bytes, QW pairs, all-zero beats and all-zero bursts."""
    bench = await start(dut, 22)
    rng = bench.rng
    patterns = []
    lanes = BUS_BYTES
    full = (1 << lanes) - 1
    patterns.append(int("0110" * (lanes // 4), 2))
    patterns.append(int("1001" * (lanes // 4), 2))
    patterns.append(int("00010000" * (lanes // 8), 2))
    patterns.append(int("10000001" * (lanes // 8), 2))
    patterns.append(full & ~(1 << 5))
    patterns.append(full & ~0xF0)
    patterns.append(int("6FF6" * (lanes // 16), 16))
    patterns.append(int("5FF0" * (lanes // 16), 16))
    patterns.append(0x0F0F)
    patterns.append(0xF00F)
    patterns.append(1 << (lanes - 1))
    patterns.append(0)
    for pattern in patterns:
        request = mem(0x5000_0000, 3, MAX_SIZE)
        bench.add(request, [(rng.getrandbits(DATA_BITS), pattern) for _ in range(4)], 0)
    for _ in range(200):
        request = random_request(rng, kinds=False)
        bench.add(request, make_beats(rng, request, rng.choice(("random", "sparse", "holes",
                                                                  "zero", "mixed"))),
                  rng.randrange(3))
    await bench.run(400000)
    bench.final_checks()


@cocotb.test()
async def random_traffic(dut):
    """Random bursts, strobes, MPS and configuration writes, with stalls on every channel."""
    bench = await start(dut, 23)
    rng = bench.rng
    for _ in range(600):
        request = random_request(rng)
        bench.add(request, make_beats(rng, request, "mixed"), rng.randrange(4))
    await bench.run(600000)
    bench.final_checks()
    dut._log.info("%d TLPs, %d B", bench.tlp_count, bench.b_count)


@cocotb.test()
async def early_b(dut):
    """With the posted stream held, every burst that fits the buffer still gets its B."""
    bench = await start(dut, 24)
    rng = bench.rng
    bench.posted_stall = 1.0
    bench.b_stall = 0.0
    bursts = 0
    rows = 0
    while True:
        request = mem(0x6000_0000 + 0x1000 * bursts, 15, MAX_SIZE)
        if rows + 16 > ROWS:
            break
        bench.add(request, make_beats(rng, request), 1)
        rows += 16
        bursts += 1
    for _ in range(3000):
        await bench.cycle()
        if bench.b_count == bursts:
            break
    assert bench.b_count == bursts, f"{bench.b_count} of {bursts} B with the posted stream held"
    assert bench.tlp_count == 0
    dut._log.info("B offered %d cycles after the last W beat at most", bench.b_latency_max)
    assert bench.b_latency_max <= 3, f"B {bench.b_latency_max} cycles after the last W beat"
    assert bench.takes == bursts
    # One more burst must wait for rows
    request = mem(0x7000_0000, 15, MAX_SIZE)
    bench.add(request, make_beats(rng, request), 1)
    for _ in range(50):
        await bench.cycle()
    assert len(bench.requests) == 1, "AW taken without rows for it"
    bench.posted_stall = 0.0
    await bench.run(20000)
    bench.final_checks()


@cocotb.test()
async def b_backpressure(dut):
    """B held for long stretches: AW stops once the B slots are used, nothing is lost."""
    bench = await start(dut, 25)
    rng = bench.rng
    bench.b_stall = 0.97
    for _ in range(100):
        request = mem(0x100_0000 + 0x40 * rng.randrange(1000), 0, MAX_SIZE, rid=rng.randrange(16))
        bench.add(request, make_beats(rng, request, "mixed"), 0)
    await bench.run(200000)
    bench.final_checks()


async def measure(bench, mps_code, bursts=24):
    """Posted beats per cycle and payload bytes per bus width per cycle, first beat to last."""
    rng = bench.rng
    bench.aw_gap = bench.w_gap = bench.posted_stall = bench.b_stall = 0.0
    length = 4096 // BUS_BYTES - 1
    for index in range(bursts):
        request = mem(0x8000_0000 + 0x1000 * index, length, MAX_SIZE)
        bench.add(request, make_beats(rng, request), mps_code)
    beats_before = bench.posted_beats_seen
    payload_before = bench.payload_bytes
    first = last = None
    while bench.busy():
        await bench.cycle()
        if bench.posted_beats_seen > beats_before:
            if first is None:
                first = bench.cycle_count
            last = bench.cycle_count
        assert bench.cycle_count < 200000, "throughput run stuck"
    bench.final_checks()
    cycles = last - first + 1
    beats = bench.posted_beats_seen - beats_before
    payload = bench.payload_bytes - payload_before
    return beats / cycles, payload / (cycles * BUS_BYTES)


@cocotb.test()
async def throughput(dut):
    """Full-strobe 4 KB INCR bursts back to back: posted beats per cycle at MPS 128 to 512."""
    bench = await start(dut, 26)
    results = {}
    for mps_code in (0, 1, 2):
        beat_rate, payload_rate = await measure(bench, mps_code)
        results[128 << mps_code] = beat_rate
        dut._log.info("THROUGHPUT data_bits=%d mps=%d beats_per_cycle=%.3f payload=%.3f",
                      DATA_BITS, 128 << mps_code, beat_rate, payload_rate)
    for mps, beat_rate in results.items():
        assert beat_rate >= 0.99, f"MPS {mps}: {beat_rate:.3f} beats per cycle"


@cocotb.test()
async def containment_mid_burst(dut):
    """Containment during a burst: every W beat taken, B SLVERR unless offered before."""
    bench = await start(dut, 27)
    rng = bench.rng
    for index in range(12):
        request = mem(0x9000_0000 + 0x1000 * index, 15, MAX_SIZE, rid=index)
        bench.add(request, make_beats(rng, request, "mixed"), 1)
    for _ in range(40):
        await bench.cycle()
    bench.contained = 1
    await bench.run(50000)
    bench.final_checks()
    assert bench.b_count == 12


@cocotb.test()
async def cfg_writes(dut):
    """Configuration writes between memory writes: records in order, B from their answers."""
    bench = await start(dut, 28)
    rng = bench.rng
    for index in range(120):
        if index % 3 == 0:
            request = cfg_request(rng, 0x0123_4000)
            bench.add(request, make_beats(rng, request, rng.choice(("full", "random"))), 0)
        else:
            request = random_request(rng, kinds=False)
            bench.add(request, make_beats(rng, request, "mixed"), rng.randrange(3))
    await bench.run(300000)
    bench.final_checks()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset under traffic, then an AW and its W in the first cycle after reset."""
    bench = await start(dut, 29)
    rng = bench.rng
    for _ in range(40):
        request = random_request(rng, kinds=False)
        bench.add(request, make_beats(rng, request, "mixed"), 1)
    for _ in range(300):
        await bench.cycle()
    assert bench.tlp_count and bench.expected_tlps, "reset should meet traffic in flight"
    await reset(bench)
    bench.__init__(dut, rng)
    bench.aw_gap = bench.w_gap = 0.0
    request = mem(0xA000_0010, 3, MAX_SIZE)
    bench.add(request, make_beats(rng, request), 0)
    bench.drive()
    await ReadOnly()
    assert int(dut.wr_req_ready_o.value), "AW refused in the first cycle after reset"
    bench.check()
    for _ in range(30):
        request = random_request(rng, kinds=False)
        bench.add(request, make_beats(rng, request, "mixed"), 2)
    await bench.run(100000)
    bench.final_checks()


@cocotb.test()
async def outputs_ignore_inputs(dut):
    """Mixed traffic with a filling buffer, B held and configuration answers, where every cycle
    scrambles the inputs before the edge: the outputs come from flops only."""
    bench = await start(dut, 31)
    rng = bench.rng
    bench.posted_stall = 0.6
    bench.b_stall = 0.4
    for index in range(160):
        if index % 5 == 0:
            request = cfg_request(rng, 0x0456_7000)
            bench.add(request, make_beats(rng, request, "random"), 0)
        else:
            request = random_request(rng, kinds=False)
            bench.add(request, make_beats(rng, request, "mixed"), rng.randrange(3))
    waits = answers = 0
    for _ in range(200000):
        await bench.probed_cycle()
        waits += int(dut.wr_req_valid_i.value) and not int(dut.wr_req_ready_o.value)
        answers += int(dut.cfg_wr_done_valid_i.value)
        if not bench.busy():
            break
    assert not bench.busy(), "probed traffic stuck"
    await bench.expect_idle()
    bench.final_checks()
    dut._log.info("%d cycles probed, %d with an AW waiting, %d with a configuration answer",
                  bench.cycle_count, waits, answers)
    assert waits >= 100 and answers >= 20, "too few waiting AWs or answers for the probe"


def strobe_bytes(*spans):
    strb = 0
    for first, last in spans:
        for byte in range(first, last + 1):
            strb |= 1 << byte
    return strb


@cocotb.test(skip=DATA_BITS != 512)
async def spec_examples(dut):
    """The examples of the Write TLPs section, typed in, through the model and the engine."""
    bench = await start(dut, 30)
    rng = bench.rng
    full = (1 << BUS_BYTES) - 1
    examples = [
        (mem(0x1000_0040, 3, 6), None,
         [(0x1000_0040, 16, 0xF, 0xF), (0x1000_0080, 32, 0xF, 0xF), (0x1000_0100, 16, 0xF, 0xF)]),
        (mem(0x2000_0002, 0, 6), None, [(0x2000_0000, 16, 0b1100, 0xF)]),
        (mem(0x3000_0000, 0, 6), strobe_bytes((0, 1), (6, 7)), [(0x3000_0000, 2, 0b0011, 0b1100)]),
        (mem(0x3000_0000, 0, 6), strobe_bytes((4, 5), (8, 9)),
         [(0x3000_0004, 1, 0b0011, 0), (0x3000_0008, 1, 0b0011, 0)]),
        (mem(0x3000_0000, 0, 6), strobe_bytes((0, 5), (8, 63)),
         [(0x3000_0000, 2, 0xF, 0b0011), (0x3000_0008, 14, 0xF, 0xF)]),
        (mem(0x3000_0000, 0, 6), strobe_bytes((0, 0), (2, 2), (4, 11)),
         [(0x3000_0000, 1, 0b0101, 0), (0x3000_0004, 2, 0xF, 0xF)]),
        (mem(0x3000_0000, 0, 6), strobe_bytes((1, 20), (22, 63)),
         [(0x3000_0000, 6, 0b1110, 0b0001), (0x3000_0014, 11, 0b1100, 0xF)]),
        (mem(0x4000_0028, 15, 3, BURST_WRAP), None,
         [(0x4000_0028, 22, 0xF, 0xF), (0x4000_0000, 10, 0xF, 0xF)]),
        (mem(0x5000_0102, 3, 1, BURST_FIXED), None, [(0x5000_0100, 1, 0b1100, 0)] * 4),
    ]
    for request, strb, listed in examples:
        beats = make_beats(rng, request)
        if strb is not None:
            beats = [(data, strb & full) for data, _ in beats]
        got = [(t.address, t.length, t.first_be, t.last_be)
               for t in expected_tlps(request, beats, BUS_BYTES, 128, REQUESTER_ID)]
        assert got == listed, f"model gives {got} for {request}, the specification {listed}"
        bench.add(request, beats, 0)
    await bench.run(20000)
    bench.final_checks()
    assert bench.tlp_count == 19
