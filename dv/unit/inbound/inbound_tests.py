"""Inbound path tests: device reads and writes through the DMA master, messages and errors."""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from env.memory import TwoSlaveMemory
from env.tlp_codec import new_tlp
from ib_env import MEM_SIZE, InboundEnv, pack_beats, tlp_beats
from ib_model import (IRQ_INTX, IRQ_MSI, MSG_ERR, check_cpl, expected_read_cpls, mem_read,
                      mem_write, message_header, write_mask)

DEVICE_ID = 0x0200
MSI_BASE = 0xFEE0_0000 % MEM_SIZE + 0x4_0000_0000


class Scenario:
    """Requests of both ports with what the model expects from them."""

    def __init__(self, env):
        self.env = env
        self.reads = [[], []]
        self.records = [[], []]
        self.tag = [0, 0]
        self.rcb = 64
        self.log = []

    def next_tag(self, port):
        self.tag[port] = (self.tag[port] + 1) % 256
        return self.tag[port]

    def write(self, port, address, data, ep=False):
        env = self.env
        tlp = mem_write(DEVICE_ID + port, address, data, ep=ep)
        env.ports[port].send(tlp)
        self.log.append(("write", port, address, len(data)))
        if not ep:
            mask = write_mask(tlp)
            base = tlp.address
            for offset in range(len(mask)):
                if ((base + offset) % MEM_SIZE) // env.beat_bytes in env.bad_beats:
                    mask[offset] = 0
            payload = bytes(tlp.data)
            env.memory.write(base, payload, mask)
            # A write may pass an earlier read, so that read may also see the new bytes
            low = base % MEM_SIZE
            end = low + len(mask)
            for _, wants in self.reads[port]:
                for want in wants:
                    start = want["start"] % MEM_SIZE
                    stop = start + want["end"] - want["start"]
                    if want["data"] is not None and start < end and low < stop:
                        dw_start = want["start"] & ~3
                        want["alternatives"].append(
                            env.memory.read(dw_start, len(want["data"])))
        return tlp

    def read(self, port, address, length, tc=0, attr=0, enables=None):
        env = self.env
        tlp = mem_read(DEVICE_ID + port, address, length, self.next_tag(port), tc, attr)
        if enables is not None:
            tlp.first_be, tlp.last_be = enables
        env.ports[port].send(tlp)
        self.log.append(("read", port, address, length))
        mps = 128 << env.ports[port].mps_code
        decode_error = env.faults is not None and env.faults.decode_error
        error = CplStatus.UR if decode_error else CplStatus.CA
        want = expected_read_cpls(tlp, env.memory, mps, env.bad_beats, env.beat_bytes, error)
        for item in want:
            item["alternatives"] = []
        self.reads[port].append((tlp, want))
        return tlp

    def unsupported(self, port, tlp):
        """A non-posted request that gets one UR completion."""
        tlp.requester_id = PcieId.from_int(DEVICE_ID + port)
        tlp.tag = self.next_tag(port)
        self.env.ports[port].send(tlp)
        byte_count = 4
        lower = 0
        if tlp.fmt_type in (TlpType.MEM_READ, TlpType.MEM_READ_64):
            byte_count = tlp.get_be_byte_count()
            first = (tlp.first_be & -tlp.first_be).bit_length() - 1
            lower = (tlp.address + first) & 0x7F
        self.reads[port].append((tlp, [dict(status=CplStatus.UR, byte_count=byte_count,
                                            lower_address=lower, length=0, data=None,
                                            start=0, end=0)]))

    def check(self):
        memory = self.env.ram.read(0, MEM_SIZE)
        if memory != bytes(self.env.memory.data):
            first = next(i for i in range(MEM_SIZE) if memory[i] != self.env.memory.data[i])
            raise AssertionError(f"host memory differs from the model at {first:#x}")
        for index, port in enumerate(self.env.ports):
            # Completions of one request in address order, of different requests in any order
            pending = {}
            for request, wants in self.reads[index]:
                pending.setdefault(request.tag, deque()).extend((request, want)
                                                                for want in wants)
            want_count = sum(len(wants) for _, wants in self.reads[index])
            for got in port.cpls:
                queue = pending.get(got[0].tag)
                assert queue, f"port {index}: completion for tag {got[0].tag} not expected"
                request, want = queue.popleft()
                check_cpl(got, want, request, port.requester_id, self.rcb,
                          128 << port.mps_code)
            assert len(port.cpls) == want_count, \
                f"port {index}: {len(port.cpls)} completions, {want_count} expected"
            assert port.records == self.records[index], f"port {index}: records differ"

    def credits_balanced(self):
        for index, port in enumerate(self.env.ports):
            assert port.reserved_dws == 0 and port.reserved_tlps == 0, \
                f"port {index}: reservation left {port.reserved_dws} DWs {port.reserved_tlps} TLPs"
            assert port.take == port.release, \
                f"port {index}: credits taken {port.take} released {port.release}"


def random_address(rng, length, port):
    """Each port keeps to its own half of host memory, so their orders never meet."""
    while True:
        address = port * MEM_SIZE // 2 + rng.randrange(MEM_SIZE // 2)
        if (address & 0xFFF) + max(length, 1) <= 4096:
            if rng.random() < 0.3:
                address += rng.randrange(1, 16) << 32
            return address


async def make_env(dut, seed):
    env = InboundEnv(dut, seed, data_bits=len(dut.m_axi_rdata))
    await env.start()
    return env


@cocotb.test()
async def reads_every_size(dut):
    """Device reads of every size class and alignment at MPS 128 to 512, both ports, throttled."""
    env = await make_env(dut, 1)
    rng = env.rng
    scenario = Scenario(env)
    env.set_pause(0.3)
    for port in env.ports:
        port.gap = 0.2
        port.cpl_ready_rate = 0.8
    for mps_code in (0, 1, 2):
        for port in env.ports:
            port.set_mps(mps_code)
        for _ in range(150):
            port = rng.randrange(2)
            length = rng.choice((1, 2, 3, 4, 5, 63, 64, 65, 127, 128, 129, 256, 511, 512,
                                 rng.randrange(1, 4097), 4096, rng.randrange(1, 600)))
            scenario.read(port, random_address(rng, length, port), length, tc=rng.randrange(8),
                          attr=rng.choice((0, 1, 2, 4, 6)))
        await env.drain()
    scenario.rcb = 128
    scenario.check()
    scenario.credits_balanced()
    total = sum(len(port.cpls) for port in env.ports)
    dut._log.info("%d completions checked", total)


@cocotb.test()
async def writes_and_reads(dut):
    """Random writes with byte enables, reads after them, zero-length reads and writes."""
    env = await make_env(dut, 2)
    rng = env.rng
    scenario = Scenario(env)
    env.set_pause(0.2)
    for port in env.ports:
        port.gap = 0.1
    for _ in range(300):
        port = rng.randrange(2)
        roll = rng.random()
        if roll < 0.45:
            length = rng.choice((1, 2, 3, 4, 5, 8, 60, 64, 65, 128, rng.randrange(1, 509)))
            address = random_address(rng, length, port)
            scenario.write(port, address, bytes(rng.getrandbits(8) for _ in range(length)))
            if rng.random() < 0.4:
                scenario.read(port, address, length)
        elif roll < 0.55:
            scenario.read(port, random_address(rng, 4, port), 0)
        elif roll < 0.6:
            tlp = mem_write(DEVICE_ID + port, random_address(rng, 4, port) & ~3, b"\0\0\0\0")
            tlp.first_be = 0
            env.ports[port].send(tlp)
        else:
            length = rng.randrange(1, 700)
            scenario.read(port, random_address(rng, length, port), length)
    await env.drain()
    scenario.check()
    scenario.credits_balanced()



@cocotb.test()
async def read_byte_enables(dut):
    """Reads with every single-DW byte enable pattern, sparse ones included, and multi-DW reads
    with every legal first and last enable pair, answered with the bytes the enables span."""
    env = await make_env(dut, 16)
    rng = env.rng
    scenario = Scenario(env)
    for port in env.ports:
        port.gap = 0.1
    ends = (0b1000, 0b1100, 0b1110, 0b1111)
    for first_be in range(16):
        port = first_be % 2
        scenario.read(port, random_address(rng, 4, port) & ~3, 4, enables=(first_be, 0))
    for first_be in ends:
        for last_be in (0b0001, 0b0011, 0b0111, 0b1111):
            port = rng.randrange(2)
            length = 4 * rng.choice((2, 3, 17, 40))
            address = random_address(rng, length, port) & ~3
            scenario.read(port, address, length, enables=(first_be, last_be))
    await env.drain()
    scenario.check()
    scenario.credits_balanced()

def set_msi_window(env, base, limit):
    for port in env.ports:
        port.dut.msi_enable_i.value = 1
        port.dut.msi_base_i.value = base
        port.dut.msi_limit_i.value = limit


@cocotb.test()
async def messages_in_posted_order(dut):
    """MSI writes, INTx and error messages become records after every earlier write is visible."""
    env = await make_env(dut, 3)
    rng = env.rng
    scenario = Scenario(env)
    set_msi_window(env, MSI_BASE, MSI_BASE + 0xFFF)
    env.set_pause(0.3)
    pending = [[], []]
    checked = [0, 0]

    def hook(index):
        def check(record):
            regions = pending[index][len(env.ports[index].records) - 1]
            for address, length in regions:
                got = env.ram.read(address % MEM_SIZE, length)
                want = env.memory.read(address, length)
                assert got == want, f"port {index}: record before its earlier write landed"
            checked[index] += 1
        return check

    for index, port in enumerate(env.ports):
        port.msg_ready_rate = 0.4
        port.record_hook = hook(index)
    writes_since = [[], []]
    for _ in range(200):
        port = rng.randrange(2)
        roll = rng.random()
        requester = DEVICE_ID + port
        if roll < 0.5:
            length = rng.randrange(1, 300)
            address = random_address(rng, length, port)
            scenario.write(port, address, bytes(rng.getrandbits(8) for _ in range(length)))
            writes_since[port].append((address, length))
            continue
        if roll < 0.7:
            address = MSI_BASE + 4 * rng.randrange(1024)
            data = rng.getrandbits(32)
            tlp = mem_write(requester, address, data.to_bytes(4, "little"))
            env.ports[port].send(tlp)
            record = dict(kind=IRQ_MSI, port=port, requester_id=requester, address=address,
                          data=data)
        elif roll < 0.85:
            code = rng.randrange(0x20, 0x28)
            env.ports[port].send(pack_beats(message_header(requester, 0b100, code), [],
                                            env.beat_dws))
            record = dict(kind=IRQ_INTX, port=port, requester_id=requester, address=0,
                          data=(code & 3) | (0 if code & 4 else 0x100))
        else:
            code = rng.choice(list(MSG_ERR))
            env.ports[port].send(pack_beats(message_header(requester, 0, code), [],
                                            env.beat_dws))
            record = dict(kind=MSG_ERR[code], port=port, requester_id=requester, address=0,
                          data=0)
        scenario.records[port].append(record)
        pending[port].append(writes_since[port])
        writes_since[port] = []
    await env.drain()
    scenario.check()
    scenario.credits_balanced()
    assert checked == [len(records) for records in scenario.records]
    for index, port in enumerate(env.ports):
        errors = sum(1 for record in scenario.records[index] if record["kind"] >= 2)
        seen = (port.pulses["msg_err_cor_o"] + port.pulses["msg_err_nonfatal_o"] +
                port.pulses["msg_err_fatal_o"])
        assert seen == errors, f"port {index}: {seen} error message pulses, {errors} expected"


def raw_request(requester, fmt_type, address, length, first_be, last_be, tag=0, data=None):
    """A request header built field by field, for requests the Tlp helpers refuse to build."""
    tlp = new_tlp(fmt_type, requester, tag)
    tlp.address = address
    tlp.length = length % 1024
    tlp.first_be = first_be
    tlp.last_be = last_be
    if data is not None:
        tlp.data = bytearray(data)
    return tlp


@cocotb.test()
async def unsupported_and_malformed(dut):
    """UR for unsupported non-posted requests and window misses, drops for the rest."""
    env = await make_env(dut, 4)
    rng = env.rng
    scenario = Scenario(env)
    window = (MEM_SIZE // 4, MEM_SIZE // 4 + 0x1_FFFF)
    for port in env.ports:
        port.dut.dma_base_i.value = window[0]
        port.dut.dma_limit_i.value = window[1]
    expect = [dict(unsupported=0, engine=0, malformed=0, poisoned=0) for _ in range(2)]
    for _ in range(120):
        port = rng.randrange(2)
        requester = DEVICE_ID + port
        roll = rng.randrange(10)
        inside = window[0] + rng.randrange(0, 0x1F000, 4)
        if roll == 0:
            tlp = Tlp()
            tlp.fmt_type = rng.choice((TlpType.IO_READ, TlpType.CFG_READ_0, TlpType.CFG_READ_1))
            tlp.set_addr_be(rng.randrange(0, 1 << 12, 4), 4)
            tlp.length = 1
            tlp.last_be = 0
            scenario.unsupported(port, tlp)
            expect[port]["unsupported"] += 1
        elif roll == 1:
            tlp = Tlp()
            tlp.fmt_type = TlpType.MEM_READ_LOCKED
            tlp.set_addr_be(inside, 8)
            scenario.unsupported(port, tlp)
            expect[port]["unsupported"] += 1
        elif roll == 2:
            tlp = raw_request(requester, TlpType.FETCH_ADD, inside, 1, 0xF, 0, data=b"\1\0\0\0")
            scenario.unsupported(port, tlp)
            expect[port]["unsupported"] += 1
        elif roll == 3:
            outside = window[1] + 1 + rng.randrange(0, 0x10000, 4)
            tlp = mem_read(requester, outside + rng.randrange(4), rng.randrange(1, 200), 0)
            scenario.unsupported(port, tlp)
            expect[port]["engine"] += 1
        elif roll == 4:
            outside = window[0] - 0x1000 + rng.randrange(0, 0xF00, 4)
            env.ports[port].send(mem_write(requester, outside, b"\xAA" * 16))
            expect[port]["engine"] += 1
        elif roll == 5:
            code = rng.choice((0x19, 0x14, 0x50))
            env.ports[port].send(pack_beats(message_header(requester, 0, code), [],
                                            env.beat_dws))
            expect[port]["unsupported"] += 1
        elif roll == 6:
            # 4 KB crossing, a Last BE with one DW, and a Length the payload breaks
            kind = rng.randrange(3)
            if kind == 0:
                tlp = raw_request(requester, TlpType.MEM_READ, inside | 0xFF8, 4, 0xF, 0xF)
                env.ports[port].send(tlp)
            elif kind == 1:
                tlp = raw_request(requester, TlpType.MEM_READ, inside, 1, 0xF, 0x3)
                env.ports[port].send(tlp)
            else:
                tlp = mem_write(requester, inside, bytes(64))
                beats = tlp_beats(tlp, env.beat_dws)
                hdr, data, sop, eop, count = beats[0]
                env.ports[port].send([(hdr, data, sop, eop, count - 1)])
            expect[port]["malformed"] += 1
        elif roll == 7:
            scenario.write(port, inside, bytes(rng.getrandbits(8) for _ in range(20)), ep=True)
            expect[port]["poisoned"] += 1
        elif roll == 8:
            address = inside + rng.randrange(4)
            length = min(rng.randrange(1, 300), 4096 - (address & 0xFFF))
            scenario.write(port, address, bytes(rng.getrandbits(8) for _ in range(length)))
        else:
            address = inside + rng.randrange(4)
            scenario.read(port, address, min(rng.randrange(1, 512), 4096 - (address & 0xFFF)))
    await env.drain()
    scenario.check()
    scenario.credits_balanced()
    for index, port in enumerate(env.ports):
        assert port.pulses["unsupported_o"] == expect[index]["unsupported"], f"port {index}"
        assert port.pulses["engine_unsupported_o"] == expect[index]["engine"], f"port {index}"
        assert port.pulses["malformed_o"] == expect[index]["malformed"], f"port {index}"
        assert port.pulses["poisoned_o"] == expect[index]["poisoned"], f"port {index}"


async def run_axi_errors(dut, seed, decerr):
    env = await make_env(dut, seed)
    env.faults.decode_error = decerr
    rng = env.rng
    scenario = Scenario(env)
    env.set_pause(0.2)
    reads_failing = 0
    writes_failing = [0, 0]
    beats = MEM_SIZE // env.beat_bytes
    env.bad_beats.update(rng.randrange(beats) for _ in range(150))
    for _ in range(150):
        port = rng.randrange(2)
        length = rng.randrange(1, 4097)
        address = random_address(rng, length, port)
        if rng.random() < 0.7:
            tlp = scenario.read(port, address, length)
            reads_failing += any(w["status"] != CplStatus.SC for w in scenario.reads[port][-1][1])
        else:
            length = min(length, 500)
            tlp = scenario.write(port, address, bytes(rng.getrandbits(8) for _ in range(length)))
            start = (tlp.address % MEM_SIZE) // env.beat_bytes
            stop = ((tlp.address % MEM_SIZE) + 4 * tlp.length - 1) // env.beat_bytes
            writes_failing[port] += any(beat in env.bad_beats for beat in range(start, stop + 1))
    await env.drain()
    scenario.check()
    scenario.credits_balanced()
    assert reads_failing > 10
    for index, port in enumerate(env.ports):
        assert port.pulses["write_error_o"] == writes_failing[index], f"port {index}"
    return reads_failing


@cocotb.test()
async def axi_errors(dut):
    """SLVERR on a read turns the rest of the request into one CA completion, and on a write
    it raises the DMA error pulse."""
    await run_axi_errors(dut, 5, decerr=False)


@cocotb.test()
async def axi_decerr(dut):
    """DECERR on a read turns the rest of the request into one UR completion."""
    await run_axi_errors(dut, 11, decerr=True)


def resync_memory(env):
    env.memory.data[:] = env.ram.read(0, MEM_SIZE)


MSG_ERR_PULSES = {0x30: "msg_err_cor_o", 0x31: "msg_err_nonfatal_o", 0x33: "msg_err_fatal_o"}


@cocotb.test()
async def error_messages_on_arrival(dut):
    """Error messages queued behind device writes whose AW cannot leave are reported two
    cycles after their last beat, while their records wait until the writes are visible. An
    ERR_FATAL record waiting when containment starts still leaves."""
    env = await make_env(dut, 11)
    rng = env.rng
    scenario = Scenario(env)
    port = env.ports[0]
    aw_channel = env.ram.write_if.aw_channel
    aw_channel.set_pause_generator(iter(lambda: True, None))
    writes = 5
    for _ in range(writes):
        length = rng.randrange(1, 300)
        scenario.write(0, random_address(rng, length, 0),
                       bytes(rng.getrandbits(8) for _ in range(length)))
    codes = list(MSG_ERR)
    for code in codes:
        port.send(pack_beats(message_header(DEVICE_ID, 0, code), [], env.beat_dws))
        scenario.records[0].append(dict(kind=MSG_ERR[code], port=0, requester_id=DEVICE_ID,
                                        address=0, data=0))
    for _ in range(2000):
        if port.quiet():
            break
        await env.cycles(1)
    await env.cycles(40)
    assert not port.records, "error record left before the writes ahead of it"
    for index, code in enumerate(codes):
        last_beat = port.eop_cycles[writes + index]
        seen = port.pulse_cycles[MSG_ERR_PULSES[code]]
        assert seen == [last_beat + 2], \
            f"message {code:#x} ending in cycle {last_beat} reported in cycles {seen}"
    aw_channel.clear_pause_generator()
    aw_channel.pause = False
    await env.drain()
    scenario.check()
    scenario.credits_balanced()
    for code in codes:
        assert port.pulses[MSG_ERR_PULSES[code]] == 1, f"message {code:#x} reported again"

    # Containment while an ERR_FATAL waits behind held writes: its record still leaves
    aw_channel.set_pause_generator(iter(lambda: True, None))
    for _ in range(writes):
        length = rng.randrange(1, 300)
        port.send(mem_write(DEVICE_ID, random_address(rng, length, 0),
                            bytes(rng.getrandbits(8) for _ in range(length))))
    port.send(pack_beats(message_header(DEVICE_ID, 0, 0x33), [], env.beat_dws))
    for _ in range(2000):
        if port.quiet():
            break
        await env.cycles(1)
    await env.cycles(10)
    await FallingEdge(dut.clk_i)
    port.dut.contained_i.value = 1
    await env.cycles(20)
    aw_channel.clear_pause_generator()
    aw_channel.pause = False
    for _ in range(2000):
        if len(port.records) == len(codes) + 1:
            break
        await env.cycles(1)
    assert port.records[-1] == dict(kind=MSG_ERR[0x33], port=0, requester_id=DEVICE_ID,
                                    address=0, data=0), "ERR_FATAL record lost to containment"
    await FallingEdge(dut.clk_i)
    port.dut.contained_i.value = 0
    await env.drain()
    resync_memory(env)
    assert port.pulses[MSG_ERR_PULSES[0x33]] == 2, "ERR_FATAL not reported once more"
    assert port.take == port.release, "credits of dropped writes not released"


@cocotb.test()
async def record_withdrawn_at_containment(dut):
    """An MSI or INTx record on offer to a held stream may be withdrawn in the first cycle of
    containment, with the MSI and INTx requests behind it dropped, while an error message
    record is kept, and a record sent after the release leaves."""
    env = await make_env(dut, 12)
    rng = env.rng
    set_msi_window(env, MSI_BASE, MSI_BASE + 0xFFF)
    port = env.ports[0]

    def msi():
        address = MSI_BASE + 4 * rng.randrange(1024)
        data = rng.getrandbits(32)
        port.send(mem_write(DEVICE_ID, address, data.to_bytes(4, "little")))
        return dict(kind=IRQ_MSI, port=0, requester_id=DEVICE_ID, address=address, data=data)

    def message(routing, code):
        port.send(pack_beats(message_header(DEVICE_ID, routing, code), [], env.beat_dws))
        kind = IRQ_INTX if routing else MSG_ERR[code]
        data = (code & 3) | (0 if code & 4 else 0x100) if routing else 0
        return dict(kind=kind, port=0, requester_id=DEVICE_ID, address=0, data=data)

    for sequence in ((msi, msi, msi), (lambda: message(0b100, 0x20), msi,
                                       lambda: message(0, 0x30))):
        port.msg_ready_rate = 0.0
        port.records = []
        sent = [make() for make in sequence]
        for _ in range(500):
            await RisingEdge(dut.clk_i)
            if int(port.dut.msg_valid_o.value):
                break
        else:
            raise AssertionError("no record offered")
        await env.cycles(3)
        await FallingEdge(dut.clk_i)
        port.dut.contained_i.value = 1
        await env.cycles(60)
        await FallingEdge(dut.clk_i)
        port.dut.contained_i.value = 0
        port.msg_ready_rate = 1.0
        sent.append(msi())
        await env.drain()
        assert port.records and port.records[-1] == sent[-1], "record after the release lost"
        left = iter(sent)
        assert all(record in left for record in port.records), \
            f"records out of order or not sent: {port.records}"
        for record in sent:
            assert record["kind"] in (IRQ_MSI, IRQ_INTX) or record in port.records, \
                f"error message record withdrawn: {record}"
        assert port.take == port.release, "credits of withdrawn requests not released"


@cocotb.test()
async def containment_with_dma_in_flight(dut):
    """Containment while reads are on AXI: results are dropped, DMA slots drain, and the port
    works again after release, with a request in the first cycle after it."""
    env = await make_env(dut, 6)
    rng = env.rng
    scenario = Scenario(env)
    env.set_pause(0.7)
    port0 = env.ports[0]
    for _ in range(40):
        length = rng.randrange(1, 2048)
        scenario.read(0, random_address(rng, length, 0), length)
        length = rng.randrange(1, 2048)
        scenario.read(1, random_address(rng, length, 1), length)
    for _ in range(20):
        length = rng.randrange(1, 256)
        address = MEM_SIZE // 2 - 0x10000 + rng.randrange(0, 0x8000, 4)
        scenario.write(0, address, bytes(rng.getrandbits(8) for _ in range(length)))
    await env.cycles(300)
    assert int(dut.busy_o.value) & 1, "nothing of port 0 on AXI when containment starts"
    port0.dut.contained_i.value = 1
    late = 0
    for _ in range(10):
        length = rng.randrange(1, 512)
        port0.send(mem_read(DEVICE_ID, random_address(rng, length, 0), length, 0x80))
        late += 1
    await env.drain()
    seen = len(port0.cpls)
    want_all = [(request, want) for request, wants in scenario.reads[0] for want in wants]
    assert seen < len(want_all), "containment dropped nothing"
    for got, (request, want) in zip(port0.cpls, want_all):
        check_cpl(got, want, request, port0.requester_id, scenario.rcb, 512)
    assert port0.pulses["late_o"] == late
    assert port0.reserved_dws == 0 and port0.reserved_tlps == 0, "reservation not returned"
    assert port0.take == port0.release, "credits of discarded requests not released"
    scenario.reads[0] = []
    port0.cpls = []
    resync_memory(env)

    # Release, with a read offered in the first cycle after
    await FallingEdge(dut.clk_i)
    port0.dut.contained_i.value = 0
    scenario.read(0, random_address(rng, 64, 0), 64)
    for _ in range(30):
        port = rng.randrange(2)
        length = rng.randrange(1, 1024)
        scenario.read(port, random_address(rng, length, port), length)
    await env.drain()
    scenario.check()
    scenario.credits_balanced()


@cocotb.test()
async def reset_in_traffic(dut):
    """Block reset under reads and writes on both ports, then traffic from the first cycle."""
    env = await make_env(dut, 7)
    rng = env.rng
    env.set_pause(0.3)
    for round_index in range(3):
        scenario = Scenario(env)
        for _ in range(60):
            port = rng.randrange(2)
            length = rng.randrange(1, 1024)
            address = random_address(rng, length, port)
            if rng.random() < 0.5:
                scenario.write(port, address, bytes(rng.getrandbits(8)
                                                    for _ in range(min(length, 500))))
            else:
                scenario.read(port, address, length)
        await env.cycles(150 + 40 * round_index)
        dut.rst_ni.value = 0
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        for port in env.ports:
            assert not int(port.dut.rx_ready_o.value), "rx_ready_o high in reset"
        for name in ("m_axi_rready", "m_axi_bready", "m_axi_arvalid", "m_axi_awvalid",
                     "m_axi_wvalid"):
            assert not int(getattr(dut, name).value), f"{name} high in reset"
        await RisingEdge(dut.clk_i)
        for port in env.ports:
            port.tx.clear()
            port.beat = None
            port.cpls = []
            port.cpl_beats = []
            port.records = []
            port.reserved_dws = 0
            port.reserved_tlps = 0
            port.take = [[0, 0], [0, 0]]
            port.release = [[0, 0], [0, 0]]
        await env.cycles(2)
        await FallingEdge(dut.clk_i)
        resync_memory(env)
        scenario = Scenario(env)
        for port in range(2):
            scenario.read(port, random_address(rng, 200, port), 200)
        dut.rst_ni.value = 1
        for _ in range(40):
            port = rng.randrange(2)
            length = rng.randrange(1, 500)
            address = random_address(rng, length, port)
            if rng.random() < 0.5:
                scenario.write(port, address, bytes(rng.getrandbits(8) for _ in range(length)))
            else:
                scenario.read(port, address, length)
        await env.drain()
        scenario.check()
        scenario.credits_balanced()


async def read_throughput(dut, size, count, seed, mps_code=2):
    env = await make_env(dut, seed)
    port = env.ports[0]
    port.set_mps(mps_code)
    scenario = Scenario(env)
    base = 0x10000
    for index in range(count):
        scenario.read(0, base + (index * size) % 0x40000, size)
    await env.drain()
    scenario.check()
    busy, span = port.busy_share()
    dut._log.info("device reads of %d bytes at MPS %d: completion stream %.1f%% busy over %d "
                  "cycles", size, 128 << mps_code, 100 * busy, span)
    # The link needs 31.5 of the 34.1 GB/s the data path carries
    assert busy >= 31.5 / 34.1, f"completion stream only {100 * busy:.1f}% busy"


@cocotb.test()
async def throughput_512(dut):
    """Back-to-back 512-byte device reads with host memory at full rate fill the link."""
    await read_throughput(dut, 512, 128, 8)


@cocotb.test()
async def throughput_64(dut):
    """Back-to-back single-beat device reads, one completion a cycle."""
    await read_throughput(dut, 64, 256, 13)


@cocotb.test()
async def throughput_4096(dut):
    """Back-to-back 4 KB device reads with host memory at full rate fill the link."""
    await read_throughput(dut, 4096, 24, 9)


@cocotb.test()
async def throughput_4096_mps128(dut):
    """The same with 128-byte completions, one every two beats."""
    await read_throughput(dut, 4096, 24, 10, mps_code=0)


def watch_w(dut, env):
    cycles = []

    async def watch():
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                cycles.append(env.cycle)

    cocotb.start_soon(watch())
    return cycles


def middle_busy(cycles):
    """The middle half leaves out the pipeline fill and the last bursts."""
    window = cycles[len(cycles) // 4:3 * len(cycles) // 4]
    return len(window) / (window[-1] - window[0] + 1), window[-1] - window[0] + 1


async def write_stream(env, mps_code, count, base=0x10000, limit=20000):
    """Back-to-back writes of MPS bytes from port 0, and how busy W was in their middle half."""
    rng = env.rng
    env.ports[0].set_mps(mps_code)
    size = 128 << mps_code
    scenario = Scenario(env)
    cycles = watch_w(env.top, env)
    for index in range(count):
        scenario.write(0, base + size * index, bytes(rng.getrandbits(8) for _ in range(size)))
    await env.drain(limit=limit)
    scenario.check()
    return middle_busy(cycles)


async def write_throughput(dut, mps_code, count, seed):
    env = await make_env(dut, seed)
    busy, span = await write_stream(env, mps_code, count)
    dut._log.info("device writes of %d bytes: W %.1f%% busy over %d cycles", 128 << mps_code,
                  100 * busy, span)
    assert busy >= 31.5 / 34.1, f"W only {100 * busy:.1f}% busy"


@cocotb.test()
async def write_throughput_128(dut):
    """Back-to-back device writes of 128 bytes keep W busy at link rate."""
    await write_throughput(dut, 0, 256, 14)


@cocotb.test()
async def write_throughput_512(dut):
    """The same with writes of 512 bytes."""
    await write_throughput(dut, 2, 96, 15)


@cocotb.test()
async def dma_weights(dut):
    """With both ports always waiting, AW grants follow the DMA weights, 3 to 1."""
    env = await make_env(dut, 12)
    rng = env.rng
    scenario = Scenario(env)
    dut.weight_i.value = (1 << 4) | 3
    rate = random.Random(5)

    def slow():
        while True:
            yield rate.random() < 0.6

    env.ram.write_if.aw_channel.set_pause_generator(slow())
    order = []

    async def watch():
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                order.append(int(dut.m_axi_awid.value) >> (len(dut.m_axi_awid) - 3))

    cocotb.start_soon(watch())
    for index in range(200):
        for port in range(2):
            address = port * MEM_SIZE // 2 + 0x1000 + 64 * index
            scenario.write(port, address, bytes(rng.getrandbits(8) for _ in range(64)))
    await env.drain()
    scenario.check()
    window = order[40:200]
    share = window.count(0) / len(window)
    dut._log.info("port 0 took %.2f of %d AW grants with weights 3 and 1", share, len(window))
    assert 0.70 <= share <= 0.80, f"port 0 share {share:.2f}, weights give 0.75"


@cocotb.test()
async def posted_pass_blocked_reads(dut):
    """With no completion space granted, reads wait and later writes still reach memory."""
    env = await make_env(dut, 13)
    rng = env.rng
    scenario = Scenario(env)
    port = env.ports[0]
    port.hold_grants = True
    for _ in range(20):
        length = rng.randrange(1, 512)
        scenario.read(0, random_address(rng, length, 0) & ~0xFFFF, length)
    writes = []
    for _ in range(30):
        length = rng.randrange(1, 256)
        address = MEM_SIZE // 4 + rng.randrange(0, 0x8000, 4)
        scenario.write(0, address, bytes(rng.getrandbits(8) for _ in range(length)))
        writes.append((address, length))
    for _ in range(3000):
        await RisingEdge(dut.clk_i)
        if port.quiet() and not int(dut.busy_o.value) & 1:
            break
    assert port.quiet(), "writes held behind reads that wait for completion space"
    await env.cycles(50)
    assert not port.cpls, "a read completed without its reservation"
    for address, length in writes:
        assert env.ram.read(address, length) == env.memory.read(address, length), \
            f"write at {address:#x} not in memory while reads wait"
    port.hold_grants = False
    await env.drain()
    scenario.check()
    scenario.credits_balanced()


async def fill_posted_queue(env, scenario, sizes, least):
    """Writes queued behind an INTx record that the message unit does not take, so the posted
    queue never pops. The stream must take at least `least` writes before it stops, and
    everything must land once the record is taken."""
    port = env.ports[0]
    port.msg_ready_rate = 0.0
    port.send(pack_beats(message_header(DEVICE_ID, 0b100, 0x20), [], env.beat_dws))
    scenario.records[0].append(dict(kind=IRQ_INTX, port=0, requester_id=DEVICE_ID, address=0,
                                    data=0x100))
    taken = len(port.eop_cycles)
    records = len(port.records)
    base = MEM_SIZE // 8
    for index, size in enumerate(sizes):
        scenario.write(0, base + 0x200 * index, bytes(env.rng.getrandbits(8) for _ in range(size)))
    still = 0
    seen = taken
    while still < 300:
        await env.cycles(1)
        still = still + 1 if len(port.eop_cycles) == seen else 0
        seen = len(port.eop_cycles)
    writes = seen - taken - 1
    assert not port.quiet() and not int(port.dut.rx_ready_o.value), \
        f"all {len(sizes)} writes were taken behind a held record"
    assert writes >= least, f"the stream stopped after {writes} writes, {least} fit the credits"
    assert len(port.records) == records, "the record left while the message unit held it off"
    port.msg_ready_rate = 1.0
    await env.drain()
    return writes


@cocotb.test()
async def posted_queue_fills(dut):
    """The posted queues fill up to their room behind a record that cannot leave: 40 writes of
    512 bytes for the payload queue and 100 one-beat writes for the header queue. Every write
    inside the advertised posted credits (512 data, 64 headers) is taken, the receive stream
    then stops with nothing lost, and all of it lands in order."""
    env = await make_env(dut, 37)
    scenario = Scenario(env)
    data_writes = await fill_posted_queue(env, scenario, [512] * 40, 8192 // 512)
    one_beat = [env.rng.randrange(1, env.beat_bytes + 1) for _ in range(100)]
    header_writes = await fill_posted_queue(env, scenario, one_beat, 64)
    dut._log.info("stream stopped after %d writes of 512 bytes and %d one-beat writes",
                  data_writes, header_writes)
    scenario.check()
    scenario.credits_balanced()


async def make_slaves_env(dut, seed, **options):
    env = InboundEnv(dut, seed, data_bits=len(dut.m_axi_rdata))
    memory = TwoSlaveMemory(dut, MEM_SIZE, dut.clk_i, dut.rst_ni, **options)
    await env.start(memory)
    return env, memory


async def write_depth(dut, mps_code, count, seed):
    env, _ = await make_slaves_env(dut, seed, granule=MEM_SIZE, write_latency=(533, 533))
    busy, span = await write_stream(env, mps_code, count, limit=40000)
    dut._log.info("device writes of %d bytes, B after 533 cycles: W %.1f%% busy over %d cycles",
                  128 << mps_code, 100 * busy, span)
    assert busy >= 31.5 / 34.1, f"W only {100 * busy:.1f}% busy"


@cocotb.test()
async def write_depth_slow_b_128(dut):
    """With B 533 cycles after the last W beat, writes of 128 bytes still keep W at link rate."""
    await write_depth(dut, 0, 1200, 21)


@cocotb.test()
async def write_depth_slow_b_256(dut):
    """The same at MPS 256."""
    await write_depth(dut, 1, 600, 22)


@cocotb.test()
async def write_depth_slow_b_512(dut):
    """The same at MPS 512."""
    await write_depth(dut, 2, 300, 23)


async def flag_after_data(dut, ordered, seed):
    """Pairs of a 512-byte buffer on slave 0 and a 16-byte flag on slave 1, slave 0 slow."""
    env, memory = await make_slaves_env(dut, seed, granule=4096, write_latency=(300, 10),
                                        serialize_writes=False)
    rng = env.rng
    port = env.ports[0]
    port.dut.write_order_i.value = int(ordered)
    port.dut.granule_i.value = 4
    scenario = Scenario(env)
    pairs = []
    for index in range(12):
        data = 0x20000 + 0x2000 * index
        flag = data + 0x1000
        scenario.write(0, data, bytes(rng.getrandbits(8) for _ in range(512)))
        scenario.write(0, flag, bytes(rng.getrandbits(8) for _ in range(16)))
        pairs.append((data, flag))
    await env.drain(limit=40000)
    scenario.check()
    seen = {address: cycle for cycle, address, _ in memory.visible_log}
    passed = [(data, flag) for data, flag in pairs if seen[flag] < seen[data]]
    mixed = [(cycle, address, sorted(granules)) for cycle, _, address, granules in memory.aw_log
             if granules and granules != {address // 4096}]
    return passed, mixed


@cocotb.test()
async def ordered_writes_two_slaves(dut):
    """With WRITE_ORDER set, no flag on the fast slave is visible before its data on the slow
    one, and no AW joins waiting writes of another granule."""
    passed, mixed = await flag_after_data(dut, True, 24)
    assert not passed, f"flags visible before their data: {passed}"
    assert not mixed, f"AWs sent with writes of another granule waiting: {mixed[:4]}"


@cocotb.test()
async def unordered_writes_two_slaves(dut):
    """With WRITE_ORDER clear the same memory lets flags pass their data, which is the case the
    mode exists for; this shows the check above can fail."""
    passed, mixed = await flag_after_data(dut, False, 24)
    dut._log.info("%d of 12 flags visible before their data with the mode off", len(passed))
    assert passed and mixed, "the interconnect model never reordered, so it proves nothing"


async def ordered_write_rate(dut, ordered, granule_code, seed):
    env, _ = await make_slaves_env(dut, seed, granule=MEM_SIZE, write_latency=(60, 60))
    port = env.ports[0]
    port.dut.write_order_i.value = int(ordered)
    port.dut.granule_i.value = granule_code
    busy, span = await write_stream(env, 2, 160, base=0x40000, limit=40000)
    dut._log.info("writes of 512 bytes, WRITE_ORDER %d, granule %d bytes, B after 60 cycles: "
                  "W %.1f%% busy over %d cycles", ordered, 256 << granule_code, 100 * busy, span)
    return busy


@cocotb.test()
async def ordered_write_throughput(dut):
    """Inside one granule the mode costs nothing. Moving to a new 4 KiB granule every eight
    writes costs one B round trip each time, which the log reports."""
    off = await ordered_write_rate(dut, False, 4, 25)
    assert off >= 31.5 / 34.1, f"mode off: W only {100 * off:.1f}% busy"


@cocotb.test()
async def ordered_write_throughput_one_granule(dut):
    """With the mode on and a 1 MiB granule, the stream stays at link rate."""
    on = await ordered_write_rate(dut, True, 12, 25)
    assert on >= 31.5 / 34.1, f"mode on: W only {100 * on:.1f}% busy"


@cocotb.test()
async def ordered_write_throughput_4k_granule(dut):
    """With the mode on and 4 KiB granules, each granule change waits for the B responses."""
    on = await ordered_write_rate(dut, True, 4, 25)
    assert on < 31.5 / 34.1, "granule changes cost nothing, so the mode cannot be holding writes"


async def slot_read_rate(dut, size, count, seed, latency=100):
    """Reads alternating between two slaves behind an interconnect that keeps one ID at one
    slave at a time."""
    env, memory = await make_slaves_env(dut, seed, granule=4096, read_latency=(latency, latency))
    port = env.ports[0]
    scenario = Scenario(env)
    for index in range(count):
        scenario.read(0, 0x10000 + 0x1000 * (index % 128), size)
    await env.drain(limit=40000)
    scenario.check()
    scenario.credits_balanced()
    busy, span = port.busy_share()
    ids = {ident for _, ident, _, _ in memory.ar_log}
    switches = memory.mid_burst_switches()
    dut._log.info("device reads of %d bytes to two alternating slaves at %d cycles: completion "
                  "stream %.1f%% busy over %d cycles, %d ARIDs, %d R beats inside another "
                  "burst", size, latency, 100 * busy, span, len(ids), switches)
    assert busy >= 31.5 / 34.1, f"completion stream only {100 * busy:.1f}% busy"
    assert switches > count, "R beats of different reads hardly interleaved"


@cocotb.test()
async def slot_reads_alternating_512(dut):
    """512-byte reads alternating between two slaves 100 cycles away fill the link."""
    await slot_read_rate(dut, 512, 160, 31)


@cocotb.test()
async def slot_reads_alternating_4096(dut):
    """4 KB reads alternating between two slaves 100 cycles away fill the link."""
    await slot_read_rate(dut, 4096, 24, 32)


@cocotb.test()
async def slot_reads_two_slaves(dut):
    """Slave 1 answers 2,000 cycles late. Port 0 sends one 4 KB read to it and then 512-byte
    reads to slave 0, and port 1 reads slave 0 only. Both ports' fast reads finish long before
    the slow read returns, every R beat lands in its own read, and ARIDs stay unique."""
    env, memory = await make_slaves_env(dut, 33, granule=4096, read_latency=(100, 2000))
    scenario = Scenario(env)
    slow = scenario.read(0, 0x11000, 4096)
    fast = [[], []]
    for index in range(24):
        for port in range(2):
            address = port * MEM_SIZE // 2 + 0x20000 + 0x2000 * index
            fast[port].append(scenario.read(port, address, 512).tag)
    await env.drain(limit=40000)
    scenario.check()
    scenario.credits_balanced()
    slow_first = min(cycle for tlp, _, cycle in env.ports[0].cpls if tlp.tag == slow.tag)
    for port in range(2):
        last = max(cycle for tlp, _, cycle in env.ports[port].cpls if tlp.tag in fast[port])
        dut._log.info("port %d: last fast read done at cycle %d, slow read's first completion "
                      "at %d", port, last, slow_first)
        assert last < slow_first - 1000, f"port {port}: fast reads held by the slow read"
    # No ARID is reused while its read is outstanding
    outstanding = {}
    events = sorted([(cycle, 0, ident) for cycle, ident, _, _ in memory.ar_log] +
                    [(cycle, 1, ident) for cycle, ident, last in memory.r_log if last])
    for _, kind, ident in events:
        if kind == 0:
            assert not outstanding.get(ident), f"ARID {ident:#x} reused while outstanding"
            outstanding[ident] = True
        else:
            outstanding[ident] = False
    ports = {ident >> (len(dut.m_axi_arid) - 3) for _, ident, _, _ in memory.ar_log}
    assert ports == {0, 1}, f"ARIDs carry ports {ports}"
    dut._log.info("%d ARIDs used", len({ident for _, ident, _, _ in memory.ar_log}))


@cocotb.test()
async def ar_refused_holds_ports(dut):
    """DR-33: slave 1 holds at most 16 reads and answers 2,000 cycles late. Port 0 sends 17
    one-beat reads to it, so the 17th AR is refused and stays in the master's AR slice until
    slave 1 returns its first read. Port 1's reads to slave 0, sent meanwhile, get no AR and
    no completion until then, and every read completes afterwards."""
    env, memory = await make_slaves_env(dut, 35, granule=4096, read_latency=(100, 2000),
                                        read_depth=(None, 16))
    scenario = Scenario(env)
    port_shift = len(dut.m_axi_arid) - 3
    refused = []

    async def watch():
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.m_axi_arvalid.value) and not int(dut.m_axi_arready.value):
                refused.append((memory.cycle, int(dut.m_axi_arid.value) >> port_shift))

    cocotb.start_soon(watch())
    for index in range(17):
        scenario.read(0, 0x11000 + 0x2000 * index, 64)
    await env.cycles(300)
    sent = memory.cycle
    offset = env.cycle - memory.cycle
    fast = [scenario.read(1, MEM_SIZE // 2 + 0x20000 + 0x2000 * index, 512).tag
            for index in range(8)]
    await env.drain(limit=20000)
    scenario.check()
    scenario.credits_balanced()

    # The 17th AR of port 0 and the first AR of port 1
    slow_ars = [cycle for cycle, ident, _, _ in memory.ar_log if ident >> port_shift == 0]
    fast_ars = [cycle for cycle, ident, _, _ in memory.ar_log if ident >> port_shift == 1]
    assert len(slow_ars) == 17 and len(fast_ars) == 8, \
        f"{len(slow_ars)} ARs of port 0 and {len(fast_ars)} of port 1 reached host memory"
    held = slow_ars[16]
    first_return = min(cycle for cycle, ident, last in memory.r_log
                       if last and ident >> port_shift == 0)
    dut._log.info("17th AR of port 0 refused for %d cycles and taken at %d, slave 1's first "
                  "read done at %d, port 1's reads sent at %d and their first AR at %d",
                  len(refused), held, first_return, sent, fast_ars[0])
    assert held >= first_return, "slave 1 took a 17th read while holding 16"
    assert len(refused) >= 1000 and {port for _, port in refused} == {0}, \
        "the AR slice was not held by port 0's refused read"
    assert fast_ars[0] > held, \
        f"port 1's AR at {fast_ars[0]} passed port 0's AR refused until {held}"
    fast_first = min(cycle for tlp, _, cycle in env.ports[1].cpls if tlp.tag in fast)
    assert fast_first - offset > held, \
        f"a completion of port 1 left at {fast_first - offset}, before the AR slice was freed"


@cocotb.test()
async def contain_slow_read_release(dut):
    """Containment while a 4 KB read waits 600 cycles: the completer stays busy until the read
    has returned and been dropped, and nothing of it is sent after the release."""
    env, memory = await make_slaves_env(dut, 34, granule=4096, read_latency=(600, 600))
    scenario = Scenario(env)
    port0 = env.ports[0]
    request = scenario.read(0, 0x11000, 4096)
    await env.cycles(100)
    assert int(port0.dut.completer_busy_o.value), "the read is not in the completer"
    port0.dut.contained_i.value = 1
    while int(port0.dut.completer_busy_o.value):
        await RisingEdge(dut.clk_i)
    idle_cycle = memory.cycle
    last_r = memory.r_log[-1][0] if memory.r_log else None
    assert last_r is not None and idle_cycle > last_r, \
        f"completer idle at {idle_cycle} before the last R beat at {last_r}"
    await FallingEdge(dut.clk_i)
    port0.dut.contained_i.value = 0
    await env.cycles(200)
    late = [cycle for tlp, _, cycle in port0.cpls if tlp.tag == request.tag]
    assert not late, f"completions of the contained read sent at {late}"
    scenario.reads[0] = []
    assert port0.reserved_dws == 0 and port0.reserved_tlps == 0, "reservation left behind"
