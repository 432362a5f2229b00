"""tcl_ob_read against the piece-cutting model."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from bench_util import pulse_reset, start_clock

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from link_model import (BURST_FIXED, BURST_INCR, BURST_WRAP, REQ_CFG0, REQ_CFG1, REQ_MEM,
                        hdr_to_int, mrrs_bytes, piece_header, read_pieces)

FIELDS = ("kind", "flush", "write", "vendor_id", "beats", "first_offset", "size", "last",
          "byte_count", "lower_addr", "tc", "attr", "cells")


def piece_limit(tags, buffer_kib, tag_limit, ten_bit_tags):
    """Piece limit of the interface specification: the buffer over the usable tags rounded
    down to a power of two, from 512 to 4096 bytes."""
    usable = tags if ten_bit_tags else min(tags, 256)
    if tag_limit and tag_limit < usable:
        usable = tag_limit
    rounded = 1 << (usable.bit_length() - 1)
    return max(512, min(4096, buffer_kib * 1024 // rounded))


def cut_code(mrrs_code, limit):
    """MRRS code of the cut size, the smaller of MRRS and the piece limit."""
    size = min(mrrs_bytes(mrrs_code), limit)
    return (size // 128).bit_length() - 1


def vendor_id_read(piece):
    """A configuration read of register 0 whose First BE has bits 1 and 0 set."""
    start, stop = piece["start"], piece["stop"]
    return int(piece["kind"] in (REQ_CFG0, REQ_CFG1) and not piece["flush"]
               and start & 0xFFF == 0 and stop - start >= 2)


def write_entry(write):
    """Tag entry of a configuration write, as the specification gives it."""
    return dict(kind=write["kind"], flush=0, write=1, vendor_id=0, beats=1,
                first_offset=write["addr"] & 0x3C, size=2, last=1, byte_count=4, lower_addr=0,
                tc=0, attr=0, cells=0, id=write["id"])


def write_header(write, tag, requester_id):
    """Expected CfgWr header, encoded by cocotbext-pcie."""
    addr = write["addr"]
    tlp = Tlp()
    tlp.fmt_type = TlpType.CFG_WRITE_0 if write["kind"] == REQ_CFG0 else TlpType.CFG_WRITE_1
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = tag
    tlp.length = 1
    tlp.first_be = write["first_be"]
    tlp.last_be = 0
    tlp.completer_id = PcieId((addr >> 20) & 0xFF, (addr >> 15) & 0x1F, (addr >> 12) & 0x7)
    tlp.address = addr & 0xFFC
    return hdr_to_int(tlp.pack_header())


def random_write(rng, id_bits=8):
    addr = rng.randrange(1 << 28) & ~3
    return dict(id=rng.randrange(1 << id_bits), addr=addr, kind=rng.choice((REQ_CFG0, REQ_CFG1)),
                first_be=rng.randrange(1, 16), data=rng.getrandbits(32))
def random_read(rng, max_size=6, id_bits=8, kinds=True):
    """One legal host read as the front end would pass it on."""
    roll = rng.random()
    rid = rng.randrange(1 << id_bits)
    if kinds and roll < 0.06:
        size = rng.randrange(3)
        addr = rng.randrange(1 << 28) & ~((1 << size) - 1)
        if rng.random() < 0.3:
            addr |= rng.randrange(1 << size)
        return dict(id=rid, addr=addr, len=0, size=size, burst=BURST_INCR, flush=0,
                    kind=rng.choice((REQ_CFG0, REQ_CFG1)))
    if kinds and roll < 0.10:
        return dict(id=rid, addr=rng.randrange(1 << 40), len=0, size=rng.randrange(max_size + 1),
                    burst=BURST_INCR, flush=1, kind=REQ_MEM)
    size = rng.randrange(max_size + 1)
    burst = rng.choice((BURST_INCR, BURST_INCR, BURST_WRAP, BURST_FIXED))
    if burst == BURST_WRAP:
        length = rng.choice((1, 3, 7, 15))
    else:
        length = rng.choice((0, 1, 3, rng.randrange(256), rng.randrange(64)))
    high = rng.choice((0, 0, rng.randrange(1 << 32)))
    addr = (high << 32) | rng.randrange(1 << 32)
    if rng.random() < 0.3:
        addr = (addr & ~0xFFF) | (0x1000 - rng.randrange(1, 300))
    if burst == BURST_WRAP:
        addr &= ~((1 << size) - 1)
    return dict(id=rid, addr=addr, len=length, size=size, burst=burst, flush=0, kind=REQ_MEM)


class ObReadBench:
    def __init__(self, top, rng, name="u_ob_read", tag_bits=8, id_bits=8, max_size=6, tags=256,
                 buffer_kib=64):
        self.top = top
        self.dut = getattr(top, name)
        self.tag_bits = tag_bits
        self.tags = tags
        self.buffer_kib = buffer_kib
        self.tag_limit = 0
        self.ten_bit_tags = 0
        self.id_bits = id_bits
        self.max_size = max_size
        self.rng = rng
        self.expected = deque()
        self.requests = deque()
        self.cfg_pending = False
        self.retire_timer = 0
        self.issued = 0
        self.accepted = 0
        self.stall = 0.3
        self.requester_id = 0x0100
        self.first_cycle_request = None
        self.writes = deque()
        self.write_staged = None
        self.held = None
        self.reissue_pending = False
        self.reissue_rate = 0.0
        self.reissues = 0
        self.writes_issued = 0

    def idle_inputs(self):
        dut = self.dut
        dut.rd_req_valid_i.value = 0
        dut.rd_id_i.value = 0
        dut.rd_addr_i.value = 0
        dut.rd_len_i.value = 0
        dut.rd_size_i.value = 0
        dut.rd_burst_i.value = BURST_INCR
        dut.rd_flush_i.value = 0
        dut.rd_kind_i.value = 0
        dut.free_valid_i.value = 0
        dut.free_tag_i.value = 0
        dut.reserve_grant_i.value = 0
        dut.np_ready_i.value = 0
        dut.cfg_retire_i.value = 0
        dut.cfg_wr_valid_i.value = 0
        dut.cfg_wr_id_i.value = 0
        dut.cfg_wr_addr_i.value = 0
        dut.cfg_wr_kind_i.value = 0
        dut.cfg_wr_first_be_i.value = 0
        dut.cfg_wr_data_i.value = 0
        dut.crs_reissue_i.value = 0
        dut.max_read_request_i.value = 2
        dut.tag_limit_i.value = self.tag_limit
        dut.ten_bit_tags_i.value = self.ten_bit_tags
        dut.requester_id_i.value = self.requester_id

    def limit(self):
        return piece_limit(self.tags, self.buffer_kib, self.tag_limit, self.ten_bit_tags)

    async def reset(self, cycles=3):
        self.idle_inputs()
        await pulse_reset(self.top, cycles)
        self.expected.clear()
        self.cfg_pending = False
        self.retire_timer = 0
        self.writes.clear()
        self.write_staged = None
        self.reissue_pending = False

    def drive(self):
        dut, rng = self.dut, self.rng
        dut.tag_limit_i.value = self.tag_limit
        dut.ten_bit_tags_i.value = self.ten_bit_tags
        if self.requests:
            request = self.requests[0]
            dut.rd_req_valid_i.value = 1
            dut.rd_id_i.value = request["id"]
            dut.rd_addr_i.value = request["addr"]
            dut.rd_len_i.value = request["len"]
            dut.rd_size_i.value = request["size"]
            dut.rd_burst_i.value = request["burst"]
            dut.rd_flush_i.value = request["flush"]
            dut.rd_kind_i.value = request["kind"]
            dut.max_read_request_i.value = request["mrrs"]
        else:
            dut.rd_req_valid_i.value = 0
            dut.max_read_request_i.value = rng.randrange(8)
        stall = self.stall
        dut.free_valid_i.value = int(rng.random() >= stall)
        dut.free_tag_i.value = rng.randrange(1 << self.tag_bits)
        dut.reserve_grant_i.value = int(rng.random() >= stall)
        dut.np_ready_i.value = int(rng.random() >= stall)
        if self.writes:
            write = self.writes[0]
            dut.cfg_wr_valid_i.value = 1
            dut.cfg_wr_id_i.value = write["id"]
            dut.cfg_wr_addr_i.value = write["addr"]
            dut.cfg_wr_kind_i.value = write["kind"]
            dut.cfg_wr_first_be_i.value = write["first_be"]
            dut.cfg_wr_data_i.value = write["data"]
        else:
            dut.cfg_wr_valid_i.value = 0
        # A CRS re-issue of the request outstanding, which then is not answered before it leaves
        reissue = int(self.cfg_pending and not self.reissue_pending and
                      rng.random() < self.reissue_rate)
        dut.crs_reissue_i.value = reissue
        retire = 0
        if self.cfg_pending and not self.reissue_pending and not reissue:
            if self.retire_timer == 0:
                retire = 1
            else:
                self.retire_timer -= 1
        dut.cfg_retire_i.value = retire

    def check(self):
        """Sample at ReadOnly, before the rising edge acts."""
        dut = self.dut
        if int(dut.rd_req_valid_i.value) and int(dut.rd_req_ready_o.value):
            request = self.requests.popleft()
            self.accepted += 1
            for piece in read_pieces(request["addr"], request["len"], request["size"],
                                     request["burst"], request["flush"], request["kind"],
                                     cut_code(request["mrrs"], self.limit())):
                piece["id"] = request["id"]
                self.expected.append(piece)

        free = int(dut.free_valid_i.value)
        np_ready = int(dut.np_ready_i.value)
        reserve_valid = int(dut.reserve_valid_o.value)
        issue_valid = int(dut.issue_valid_o.value)
        np_valid = int(dut.np_valid_o.value)
        reissue_pending = self.reissue_pending
        write_fire = bool(self.write_staged and free and np_ready and not self.cfg_pending
                          and not reissue_pending)
        if reissue_pending:
            assert not issue_valid, "issue while a re-issue waits"
            assert np_valid == np_ready, "re-issue not offered"
            if np_valid:
                assert int(dut.np_hdr_o.value) == self.held[0], "re-issued header"
                assert int(dut.np_data_o.value) == self.held[1], "re-issued data"
                self.reissue_pending = False
                self.reissues += 1
        else:
            assert np_valid == issue_valid
        piece_fire = False
        if reserve_valid:
            assert self.expected, "piece offered that the model does not expect"
            head = self.expected[0]
            assert int(dut.reserve_cells_o.value) == head["cells"], \
                f"reserve cells {int(dut.reserve_cells_o.value)} != {head['cells']} for {head}"
            is_cfg = head["kind"] in (REQ_CFG0, REQ_CFG1) and not head["flush"]
            piece_fire = bool(free and int(dut.reserve_grant_i.value) and np_ready
                              and not (is_cfg and self.cfg_pending) and not write_fire
                              and not reissue_pending)
        assert issue_valid == int(write_fire or piece_fire), \
            f"issue {issue_valid}, rule gives write {write_fire} piece {piece_fire} "\
            f"(cfg {self.cfg_pending}, re-issue {self.reissue_pending}, write {self.write_staged}, "\
            f"head {self.expected[0] if self.expected else None})"
        assert int(dut.reserve_take_o.value) == int(piece_fire)

        if int(dut.cfg_retire_i.value):
            self.cfg_pending = False
        if int(dut.crs_reissue_i.value):
            self.reissue_pending = True

        tag = int(dut.free_tag_i.value)
        if write_fire:
            write = self.write_staged
            self.write_staged = None
            entry = write_entry(write)
            assert int(dut.issue_tag_o.value) == tag
            assert int(dut.issue_id_o.value) == write["id"], "write id"
            for field in FIELDS:
                got = int(getattr(dut, f"issue_{field}_o").value)
                assert got == entry[field], f"write {field}: got {got} expected {entry[field]}"
            want = write_header(write, tag, self.requester_id)
            got = int(dut.np_hdr_o.value)
            assert got == want, f"write header {got:032x} expected {want:032x} for {write}"
            assert int(dut.np_data_o.value) == write["data"], "write data"
            self.held = (want, write["data"])
            self.cfg_pending = True
            self.retire_timer = self.rng.randrange(6)
            self.writes_issued += 1
        elif piece_fire:
            head = self.expected.popleft()
            head = dict(head, write=0, vendor_id=vendor_id_read(head))
            assert int(dut.issue_tag_o.value) == tag
            assert int(dut.issue_id_o.value) == head["id"], "id"
            for field in FIELDS:
                got = int(getattr(dut, f"issue_{field}_o").value)
                assert got == head[field], f"{field}: got {got} expected {head[field]} in {head}"
            want = piece_header(head, tag, self.requester_id)
            got = int(dut.np_hdr_o.value)
            assert got == want, f"header {got:032x} expected {want:032x} for {head}"
            assert int(dut.np_data_o.value) == 0, "read with data"
            self.issued += 1
            if head["kind"] in (REQ_CFG0, REQ_CFG1) and not head["flush"]:
                self.cfg_pending = True
                self.held = (want, 0)
                self.retire_timer = self.rng.randrange(6)

        # A write taken now is offered from the next cycle
        if int(dut.cfg_wr_valid_i.value) and int(dut.cfg_wr_ready_o.value):
            assert self.write_staged is None, "write taken while one waits"
            self.write_staged = self.writes.popleft()

    async def cycle(self, wait=True):
        if wait:
            await FallingEdge(self.top.clk_i)
        self.drive()
        await ReadOnly()
        self.check()

    async def run(self, cycles_limit):
        for _ in range(cycles_limit):
            await self.cycle()
            if (not self.requests and not self.expected and not self.writes
                    and self.write_staged is None and not self.reissue_pending):
                return
        raise AssertionError(f"stuck: {len(self.requests)} requests, {len(self.expected)} pieces")


async def start(top, seed, **options):
    await start_clock(top)
    return ObReadBench(top, random.Random(seed), **options)


@cocotb.test()
async def random_reads(dut):
    """Random INCR, WRAP and FIXED reads, flush and configuration reads, random stalls."""
    bench = await start(dut, 11)
    dut = bench.dut
    await bench.reset()
    for _ in range(800):
        request = random_read(bench.rng)
        request["mrrs"] = bench.rng.randrange(8)
        bench.requests.append(request)
    await bench.run(60000)
    assert bench.issued > 2000
    dut._log.info("%d reads, %d pieces", bench.accepted, bench.issued)


@cocotb.test()
async def random_reads_wide(dut):
    """The same on a 256-bit build with 1024 tags (T9 and T8 in the header) and 12-bit IDs."""
    bench = await start(dut, 15, name="u_ob_read_wide", tag_bits=10, id_bits=12, max_size=5,
                        tags=1024, buffer_kib=8)
    dut = bench.dut
    await bench.reset()
    for _ in range(300):
        request = random_read(bench.rng, max_size=5, id_bits=12)
        request["mrrs"] = bench.rng.randrange(8)
        bench.requests.append(request)
    await bench.run(30000)
    assert bench.issued > 600


@cocotb.test()
async def directed_reads(dut):
    """Corners: 4 KB crossings, 4 KB at MRRS 128, ECAM offsets, 64-bit addresses."""
    bench = await start(dut, 12)
    dut = bench.dut
    await bench.reset()
    bench.stall = 0.0
    cases = [
        dict(addr=0x1000, len=63, size=6, burst=BURST_INCR, mrrs=0),
        dict(addr=0x0FC0, len=3, size=6, burst=BURST_INCR, mrrs=5),
        dict(addr=0x0FF3, len=15, size=3, burst=BURST_INCR, mrrs=3),
        dict(addr=0x1_0000_0FF0, len=255, size=6, burst=BURST_INCR, mrrs=7),
        dict(addr=0xFFFF_FFC0, len=3, size=6, burst=BURST_INCR, mrrs=2),
        dict(addr=0x1240, len=15, size=6, burst=BURST_WRAP, mrrs=0),
        dict(addr=0x1234, len=7, size=2, burst=BURST_WRAP, mrrs=0),
        dict(addr=0x2005, len=4, size=0, burst=BURST_FIXED, mrrs=1),
        dict(addr=0x3, len=0, size=0, burst=BURST_INCR, mrrs=0),
    ]
    for case in cases:
        bench.requests.append(dict(id=7, flush=0, kind=REQ_MEM, **case))
    for offset in (0x00, 0x02, 0x10, 0x3E):
        for size in (0, 1, 2):
            if offset & ((1 << size) - 1) and size:
                continue
            bench.requests.append(dict(id=3, addr=0x0123_4000 | offset, len=0, size=size,
                                       burst=BURST_INCR, flush=0, kind=REQ_CFG1, mrrs=2))
    bench.requests.append(dict(id=4, addr=0x4_0000_1237, len=0, size=2, burst=BURST_INCR, flush=1,
                               kind=REQ_MEM, mrrs=2))
    await bench.run(5000)


@cocotb.test()
async def throughput(dut):
    """One piece per cycle: single-piece reads back to back, and 4 KB at MRRS 128."""
    bench = await start(dut, 13)
    dut = bench.dut
    await bench.reset()
    bench.stall = 0.0
    for index in range(200):
        bench.requests.append(dict(id=index % 16, addr=0x10000 + 256 * index, len=3, size=6,
                                   burst=BURST_INCR, flush=0, kind=REQ_MEM, mrrs=1))
    for _ in range(4):
        bench.requests.append(dict(id=1, addr=0x40000, len=63, size=6, burst=BURST_INCR, flush=0,
                                   kind=REQ_MEM, mrrs=0))
    cycles = 0
    while bench.requests or bench.expected:
        await bench.cycle()
        cycles += 1
        assert cycles < 2000
    pieces = 200 + 4 * 32
    dut._log.info("%d pieces in %d cycles", pieces, cycles)
    assert cycles <= pieces + 10, f"{pieces} pieces took {cycles} cycles"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with pieces in flight, then a read in the first cycle after reset."""
    bench = await start(dut, 14)
    dut = bench.dut
    await bench.reset()
    for round_index in range(3):
        for _ in range(40):
            request = random_read(bench.rng)
            request["mrrs"] = bench.rng.randrange(8)
            bench.requests.append(request)
        for _ in range(30 + 17 * round_index):
            await bench.cycle()
        assert bench.expected or bench.requests
        await RisingEdge(bench.top.clk_i)
        bench.requests.clear()
        await bench.reset(2)
        bench.requests.append(dict(id=5, addr=0x8000_0040, len=7, size=6, burst=BURST_INCR,
                                   flush=0, kind=REQ_MEM, mrrs=0))
        await bench.cycle(wait=False)
        assert int(dut.rd_req_valid_i.value) and int(dut.rd_req_ready_o.value), \
            "read not taken in the first cycle after reset"
        await bench.run(2000)


@cocotb.test()
async def cfg_writes(dut):
    """Configuration writes among reads, one configuration request outstanding, and CRS
    re-issues of the request outstanding that go ahead of every other request."""
    bench = await start(dut, 16)
    dut = bench.dut
    await bench.reset()
    bench.reissue_rate = 0.2
    for _ in range(300):
        request = random_read(bench.rng)
        request["mrrs"] = bench.rng.randrange(8)
        bench.requests.append(request)
        if bench.rng.random() < 0.3:
            bench.writes.append(random_write(bench.rng))
    # ECAM offsets of register 0, including Vendor ID reads of one, two and four bytes
    for size in (0, 1, 2):
        bench.requests.append(dict(id=9, addr=0x0234_5000, len=0, size=size, burst=BURST_INCR,
                                   flush=0, kind=REQ_CFG0, mrrs=2))
    await bench.run(60000)
    dut._log.info("%d pieces, %d writes, %d re-issues", bench.issued, bench.writes_issued,
                  bench.reissues)
    assert bench.writes_issued > 60 and bench.reissues > 20


async def settle_limits(bench, tag_limit, ten_bit_tags):
    """Change the tag settings while no read is offered, then let the limit register follow."""
    bench.tag_limit = tag_limit
    bench.ten_bit_tags = ten_bit_tags
    for _ in range(3):
        await bench.cycle()


@cocotb.test()
async def piece_limit_follows_tags(dut):
    """The cut size is the smaller of MRRS and the buffer over the usable tags (TAG_LIMIT, and
    256 while 10-bit tags are off), rounded down to a power of two, from 512 to 4096 bytes."""
    cases = [
        ("u_ob_read", dict(tags=256, buffer_kib=64), [
            (0, 0, 512), (32, 0, 2048), (100, 0, 1024), (16, 0, 4096), (1, 0, 4096),
            (300, 0, 512), (0, 1, 512), (128, 1, 512), (64, 1, 1024),
        ]),
        ("u_ob_read_wide", dict(tags=1024, buffer_kib=8, tag_bits=10, id_bits=12, max_size=5), [
            (0, 1, 512), (0, 0, 512), (4, 0, 2048), (2, 1, 4096),
        ]),
    ]
    await start_clock(dut)
    for seed, (name, options, settings) in enumerate(cases):
        bench = ObReadBench(dut, random.Random(30 + seed), name=name, **options)
        await FallingEdge(dut.clk_i)
        await bench.reset()
        bench.stall = 0.2
        id_bits = options.get("id_bits", 8)
        max_size = options.get("max_size", 6)
        bus_size = max_size
        beats_4k = 4096 >> bus_size
        for tag_limit, ten_bit_tags, limit in settings:
            await settle_limits(bench, tag_limit, ten_bit_tags)
            assert bench.limit() == limit, f"limit {bench.limit()} expected {limit}"

            # One aligned 4 KB read at MRRS 4096 and one at MRRS 512, counted directly
            issued = bench.issued
            bench.requests.append(dict(id=1, addr=0x7000_0000, len=beats_4k - 1, size=bus_size,
                                       burst=BURST_INCR, flush=0, kind=REQ_MEM, mrrs=5))
            await bench.run(4000)
            assert bench.issued - issued == 4096 // limit, \
                f"TAG_LIMIT {tag_limit}: {bench.issued - issued} pieces for 4 KB at MRRS 4096"
            issued = bench.issued
            bench.requests.append(dict(id=1, addr=0x7000_1000, len=beats_4k - 1, size=bus_size,
                                       burst=BURST_INCR, flush=0, kind=REQ_MEM, mrrs=2))
            await bench.run(4000)
            assert bench.issued - issued == 8, "MRRS 512 cut changed by the piece limit"

            # Random reads at every MRRS against the model
            for _ in range(40):
                request = random_read(bench.rng, max_size=max_size, id_bits=id_bits)
                request["mrrs"] = bench.rng.randrange(8)
                bench.requests.append(request)
            await bench.run(20000)
        dut._log.info("%s: %d pieces", name, bench.issued)
