"""Peer-to-peer router against a routing, reservation and peer read model."""

import random
import struct
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from model.peer import request_bytes

PORTS = 4
DATA_BITS = int(cocotb.plusargs.get("data_bits", 512))
BEAT_BYTES = DATA_BITS // 8
BEAT_DWS = DATA_BITS // 32
BEAT_BITS = 128 + DATA_BITS + 2 + 5
CPL_LINES = 8192 * 8 // DATA_BITS
DW_BITS = 11
TLP_BITS = 7
PORT_BITS = 2
WEIGHT_BITS = 4
RCB = 64
MPS = 256
# Peer read entries of a requester port
ENTRIES = 32


def port_id(port):
    """Root port's own ID: bus 0, device port."""
    return port << 3


def device_id(port, function=0):
    """A device below the port, on its secondary bus."""
    return ((0x10 * (port + 1)) << 8) | function


def window(port):
    # The base sits above the bottom of its 4 GiB page, so an address below it shares its high half
    base = ((port + 1) << 32) + 0x1000_0000
    return base, base + 0x0FFF_FFFF


def hdr_to_int(pkt):
    """Header bytes as the 128-bit sideband: DW i in bits 32*i+31..32*i."""
    pkt = bytes(pkt) + bytes(16 - len(pkt))
    value = 0
    for index in range(4):
        (dw,) = struct.unpack_from(">L", pkt, 4 * index)
        value |= dw << (32 * index)
    return value


def int_to_hdr(value):
    return b"".join(struct.pack(">L", (value >> (32 * index)) & 0xFFFF_FFFF)
                    for index in range(4))


def beat_int(hdr, data, sop, eop, dw_count):
    value = hdr
    value = (value << DATA_BITS) | data
    value = (value << 1) | sop
    value = (value << 1) | eop
    return (value << 5) | dw_count


def beat_fields(value):
    dw_count = value & 0x1F
    eop = (value >> 5) & 1
    sop = (value >> 6) & 1
    data = (value >> 7) & ((1 << DATA_BITS) - 1)
    hdr = value >> (7 + DATA_BITS)
    return hdr, data, sop, eop, dw_count


def tlp_beats(tlp):
    """The TLP as stream beats: header on the sop beat, payload from lane 0."""
    hdr = hdr_to_int(tlp.pack_header())
    payload = bytes(tlp.data) if tlp.has_data() else b""
    dws = len(payload) // 4
    count = max(1, -(-dws // BEAT_DWS))
    beats = []
    for index in range(count):
        chunk = payload[index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
        beats.append(beat_int(hdr if index == 0 else 0, int.from_bytes(chunk, "little"),
                              int(index == 0), int(index == count - 1), len(chunk) // 4 % 32))
    return beats


def field(value, port, bits):
    return (value >> (port * bits)) & ((1 << bits) - 1)


def lower_address(tlp):
    """Lower Address of a read's first completion (address bits and first enabled byte)."""
    return (tlp.address & 0x7C) + tlp.get_first_be_offset()


def worst_case(address, dws):
    """Reservation of a read: its payload DWs and one completion per 64-byte block it touches."""
    first = address & ~63
    last = ((address & ~3) + 4 * dws - 1) & ~63
    return dws, (last - first) // 64 + 1


def lines_bound(dws, tlps):
    """Buffer lines that the ordering queues hold for a reservation."""
    return dws // BEAT_DWS + tlps


class Model:
    """Routing rules of the peer-to-peer router: windows, enables, containment, peer reads."""

    def __init__(self):
        self.enable = [[source != target for target in range(PORTS)] for source in range(PORTS)]
        self.contained = [False] * PORTS

    def decode(self, source, address):
        for target in range(PORTS):
            base, limit = window(target)
            if target != source and base <= address <= limit:
                return True, self.enable[source][target], target
        return False, False, 0

    def route_completion(self, requester_id):
        bus = requester_id >> 8
        for port in range(PORTS):
            if 0x10 * (port + 1) <= bus <= 0x10 * (port + 1) + 0xF:
                return port
        return None


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = Model()
        self.weights = [[1] * PORTS for _ in range(PORTS)]
        self.timeout = [40] * PORTS
        self.ready_rate = {"posted": [1.0] * PORTS, "np": [1.0] * PORTS, "cpl": [1.0] * PORTS}
        self.room = [CPL_LINES] * PORTS
        self.respond = False
        self.strict = True
        self.reset_model()

    def reset_model(self):
        self.inputs = {name: [deque() for _ in range(PORTS)] for name in ("posted", "np", "cpl")}
        self.current = {name: [None] * PORTS for name in ("posted", "np", "cpl")}
        self.expected = {name: {} for name in ("posted", "np", "cpl")}
        self.received = {name: [[] for _ in range(PORTS)] for name in ("posted", "np", "cpl")}
        self.assembling = {name: [[] for _ in range(PORTS)] for name in ("posted", "np", "cpl")}
        self.reserved_dws = [0] * PORTS
        self.reserved_tlps = [0] * PORTS
        self.reg_ops = deque()
        self.reg_issued = None
        self.reg_reads = []
        self.reserve_asks = [[] for _ in range(PORTS)]
        self.retired = [0] * PORTS
        self.numbered = [0] * PORTS
        self.unexpected = [0] * PORTS
        self.timeouts = [0] * PORTS
        self.cycle_count = 0
        self.ticks = [False] * PORTS
        self.leaks = []
        # TLPs with a beat taken while their source was contained, which must never leave
        self.tainted = {name: [] for name in ("posted", "cpl")}

    # Stimulus

    def send(self, name, source, tlp, target=0, bad=False):
        beats = tlp_beats(tlp)
        if name == "np":
            assert len(beats) == 1
        self.inputs[name][source].append((beats, target, bad))

    def expect(self, name, egress, source, tlp):
        self.expected[name].setdefault((source, egress), deque()).append(tlp_beats(tlp))

    def posted_write(self, source, target, size=None, expect=True):
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_WRITE_64
        tlp.requester_id = PcieId.from_int(device_id(source))
        base, _ = window(target)
        size = size or self.rng.choice((4, 32, 64, 100, 256, 512))
        address = base + self.rng.randrange(0, 0x10000, 4)
        tlp.set_addr_be_data(address, bytes(self.rng.randrange(256) for _ in range(size)))
        self.send("posted", source, tlp, target)
        self.numbered[source] += 1
        if expect:
            self.expect("posted", target, source, tlp)
        return tlp

    def read_request(self, source, target, size=None, tag=None, address=None):
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_READ_64
        tlp.requester_id = PcieId.from_int(device_id(source))
        tlp.tag = self.rng.randrange(256) if tag is None else tag
        base, _ = window(target)
        size = size or self.rng.choice((4, 64, 128, 200, 512, 1024))
        address = base + self.rng.randrange(0, 0x10000) if address is None else address
        tlp.set_addr_be(address, size)
        return tlp

    def completions(self, request, completer, whole=False):
        """Completions for a read, ending on RCB boundaries and carrying at most MPS."""
        remaining = request.get_be_byte_count()
        address = (request.address & ~3) + request.get_first_be_offset()
        out = []
        while remaining:
            ends = [boundary for boundary in range((address // RCB + 1) * RCB,
                                                   address + remaining, RCB)
                    if boundary - (address & ~3) <= MPS]
            if remaining + (address & 3) <= MPS:
                ends.append(address + remaining)
                if whole:
                    ends = ends[-1:]
            size = self.rng.choice(ends) - address
            cpl = Tlp.create_completion_data_for_tlp(request, PcieId.from_int(device_id(completer)))
            cpl.byte_count = remaining % 4096
            cpl.lower_address = address & 0x7F
            data = bytes(address & 3) + bytes(self.rng.randrange(256) for _ in range(size))
            cpl.set_data(data + bytes(-len(data) % 4))
            out.append(cpl)
            remaining -= size
            address += size
        return out

    # Cycle

    def drive(self):
        dut = self.dut
        for name in ("posted", "np", "cpl"):
            valid = 0
            value = 0
            targets = 0
            bad_last = 0
            for port in range(PORTS):
                if self.current[name][port] is None and self.inputs[name][port]:
                    beats, target, *bad = self.inputs[name][port].popleft()
                    self.current[name][port] = [deque(beats), target, bool(bad and bad[0]),
                                                list(beats)]
                if self.current[name][port] is not None:
                    beats, target, bad, _ = self.current[name][port]
                    valid |= 1 << port
                    value |= beats[0] << (port * BEAT_BITS)
                    targets |= target << (port * PORT_BITS)
                    bad_last |= int(bad and len(beats) == 1) << port
            getattr(dut, f"{name}_valid_i").value = valid
            getattr(dut, f"{name}_i").value = value
            if name != "cpl":
                getattr(dut, f"{name}_target_i").value = targets
            if name != "np":
                getattr(dut, f"{name}_bad_i").value = bad_last
            ready = 0
            for port in range(PORTS):
                if self.rng.random() < self.ready_rate[name][port]:
                    ready |= 1 << port
            getattr(dut, f"peer_{name}_ready_i").value = ready
        grant = 0
        reserve_valid = int(dut.peer_cpl_reserve_valid_o.value)
        reserve_dws = int(dut.peer_cpl_reserve_dws_o.value)
        reserve_tlps = int(dut.peer_cpl_reserve_tlps_o.value)
        for port in range(PORTS):
            dws = self.reserved_dws[port] + field(reserve_dws, port, DW_BITS)
            tlps = self.reserved_tlps[port] + field(reserve_tlps, port, TLP_BITS)
            if reserve_valid >> port & 1 and lines_bound(dws, tlps) <= self.room[port]:
                grant |= 1 << port
        dut.peer_cpl_grant_i.value = grant
        dut.tick_i.value = sum(1 << port for port in range(PORTS) if self.ticks[port])
        dut.contained_i.value = sum(1 << port for port in range(PORTS)
                                    if self.model.contained[port])
        if self.reg_ops:
            write, offset, value, strobes = self.reg_ops[0]
            dut.reg_valid_i.value = 1
            dut.reg_write_i.value = int(write)
            dut.reg_offset_i.value = offset
            dut.reg_wdata_i.value = value
            dut.reg_strb_i.value = strobes
        else:
            dut.reg_valid_i.value = 0
        dut.timeout_ticks_i.value = sum(self.timeout[p] << (16 * p) for p in range(PORTS))

    def check(self):
        dut = self.dut
        # The answer to a register access leaves a flop in the next cycle
        if self.reg_issued is not None:
            self.reg_reads.append((self.reg_issued, int(dut.reg_rdata_o.value),
                                   int(dut.reg_error_o.value)))
        self.reg_issued = None
        if self.reg_ops:
            _, self.reg_issued, _, _ = self.reg_ops.popleft()
        for name in ("posted", "np", "cpl"):
            valid = int(getattr(dut, f"{name}_valid_i").value)
            ready = int(getattr(dut, f"{name}_ready_o").value)
            for port in range(PORTS):
                if valid >> port & 1 and ready >> port & 1:
                    beats, _, _, whole = self.current[name][port]
                    if name in self.tainted and self.model.contained[port] and \
                            whole not in self.tainted[name]:
                        self.tainted[name].append(whole)
                    beats.popleft()
                    if not beats:
                        self.current[name][port] = None
            out_valid = int(getattr(dut, f"peer_{name}_valid_o").value)
            out_ready = int(getattr(dut, f"peer_{name}_ready_i").value)
            out = int(getattr(dut, f"peer_{name}_o").value) if out_valid else 0
            for port in range(PORTS):
                if out_valid >> port & 1 and out_ready >> port & 1:
                    beat = field(out, port, BEAT_BITS)
                    if name != "np" and beat_fields(beat)[2]:
                        self.check_fence(name, port, beat)
                    self.assembling[name][port].append(beat)
                    if name == "cpl":
                        self.reserved_dws[port] -= beat_fields(beat)[4]
                        self.reserved_tlps[port] -= beat_fields(beat)[3]
                    if beat_fields(beat)[3]:
                        self.on_tlp(name, port, self.assembling[name][port])
                        self.assembling[name][port] = []
        reserve_valid = int(dut.peer_cpl_reserve_valid_o.value)
        reserve_dws = int(dut.peer_cpl_reserve_dws_o.value)
        reserve_tlps = int(dut.peer_cpl_reserve_tlps_o.value)
        grant = int(dut.peer_cpl_grant_i.value)
        unused_valid = int(dut.peer_cpl_unused_valid_o.value)
        unused_dws = int(dut.peer_cpl_unused_dws_o.value)
        unused_tlps = int(dut.peer_cpl_unused_tlps_o.value)
        for port in range(PORTS):
            if reserve_valid >> port & 1 and grant >> port & 1:
                ask = (field(reserve_dws, port, DW_BITS), field(reserve_tlps, port, TLP_BITS))
                self.reserved_dws[port] += ask[0]
                self.reserved_tlps[port] += ask[1]
                self.reserve_asks[port].append(ask)
            if unused_valid >> port & 1:
                self.reserved_dws[port] -= field(unused_dws, port, DW_BITS)
                self.reserved_tlps[port] -= field(unused_tlps, port, TLP_BITS)
            # Every completion beat was reserved, and nothing is given back twice
            assert self.reserved_dws[port] >= 0 and self.reserved_tlps[port] >= 0, \
                f"port {port}: reservation below zero ({self.reserved_dws[port]} DWs, " \
                f"{self.reserved_tlps[port]} completions)"
        retire = int(dut.posted_retire_o.value)
        unexpected = int(dut.unexpected_cpl_o.value)
        timeouts = int(dut.timeout_o.value)
        for port in range(PORTS):
            self.retired[port] += retire >> port & 1
            self.unexpected[port] += unexpected >> port & 1
            self.timeouts[port] += timeouts >> port & 1

    def check_fence(self, name, egress, beat):
        """A first beat taken in this cycle: neither its source nor its egress port is contained."""
        hdr = Tlp.unpack_header(int_to_hdr(beat_fields(beat)[0]))
        sender = hdr.requester_id if name == "posted" else hdr.completer_id
        bus = int(sender) >> 8
        if bus == 0:
            # The router's own answer
            return
        source = bus // 0x10 - 1
        if self.model.contained[source] or self.model.contained[egress]:
            self.leaks.append((self.cycle_count, name, source, egress))

    def on_tlp(self, name, egress, beats):
        """A whole TLP left at the egress: it must be the oldest expected of one source."""
        self.received[name][egress].append(list(beats))
        if not self.strict:
            return
        if name == "np" and self.respond:
            request = Tlp.unpack_header(int_to_hdr(beat_fields(beats[0])[0]))
            source = self.model.route_completion(int(request.requester_id))
            for cpl in self.completions(request, egress):
                self.send("cpl", egress, cpl)
                self.expect("cpl", source, egress, cpl)
        for (source, port), queue in self.expected[name].items():
            if port == egress and queue and queue[0] == beats:
                queue.popleft()
                return
        raise AssertionError(
            f"{name} TLP at port {egress} is the head of no source: "
            f"{Tlp.unpack_header(int_to_hdr(beat_fields(beats[0])[0]))!r}")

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
        return (any(any(q) for q in self.inputs.values())
                or any(any(c is not None for c in v) for v in self.current.values())
                or any(q for v in self.expected.values() for q in v.values()))

    async def drain(self, limit=5000):
        for _ in range(limit):
            await self.cycle()
            if not self.pending():
                await self.run(20)
                return
        left = {name: {k: len(q) for k, q in v.items() if q} for name, v in self.expected.items()}
        raise AssertionError(f"not drained: expected still {left}")

    async def write_settings(self):
        """Enable words per source and weight words per egress, as the model holds them."""
        for source in range(PORTS):
            value = sum(int(self.model.enable[source][target]) << target
                        for target in range(PORTS))
            self.reg_ops.append((True, 4 * source, value, 0xF))
        for egress in range(PORTS):
            value = sum(self.weights[egress][source] << (WEIGHT_BITS * source)
                        for source in range(PORTS))
            self.reg_ops.append((True, 0x20 + 4 * egress, value, 0xF))
        while self.reg_ops or self.reg_issued is not None:
            await self.cycle()

    async def tick(self, ports, count=1):
        for _ in range(count):
            self.ticks = [port in ports for port in range(PORTS)]
            await self.cycle()
            self.ticks = [False] * PORTS
            await self.run(9)

    def idle_inputs(self):
        dut = self.dut
        for name in ("posted", "np", "cpl"):
            getattr(dut, f"{name}_valid_i").value = 0
            getattr(dut, f"{name}_i").value = 0
            getattr(dut, f"peer_{name}_ready_i").value = 0
        dut.posted_target_i.value = 0
        dut.np_target_i.value = 0
        dut.posted_bad_i.value = 0
        dut.cpl_bad_i.value = 0
        dut.peer_cpl_grant_i.value = 0
        dut.tick_i.value = 0
        dut.contained_i.value = 0
        dut.decode_addr_i.value = 0
        dut.window_base_i.value = sum(window(p)[0] << (64 * p) for p in range(PORTS))
        dut.window_limit_i.value = sum(window(p)[1] << (64 * p) for p in range(PORTS))
        dut.secondary_bus_i.value = sum((0x10 * (p + 1)) << (8 * p) for p in range(PORTS))
        dut.subordinate_bus_i.value = sum((0x10 * (p + 1) + 0xF) << (8 * p) for p in range(PORTS))
        dut.port_id_i.value = sum(port_id(p) << (16 * p) for p in range(PORTS))
        dut.timeout_ticks_i.value = sum(self.timeout[p] << (16 * p) for p in range(PORTS))
        dut.reg_valid_i.value = 0
        dut.reg_write_i.value = 0
        dut.reg_offset_i.value = 0
        dut.reg_wdata_i.value = 0
        dut.reg_strb_i.value = 0


async def make_bench(dut, seed):
    bench = Bench(dut, random.Random(seed))
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    bench.idle_inputs()
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
    await reset(bench)
    await bench.write_settings()
    return bench


async def reset(bench, cycles=3):
    """Reset for some cycles; returns at the falling edge where reset ends."""
    dut = bench.dut
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    bench.idle_inputs()
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        for name in ("peer_posted_valid_o", "peer_np_valid_o", "peer_cpl_valid_o",
                     "peer_cpl_reserve_valid_o", "posted_retire_o"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.reset_model()


def answer_of(bench, port):
    """Decoded completions without data that the router made at a port."""
    answers = []
    for beats in bench.received["cpl"][port]:
        hdr = Tlp.unpack_header(int_to_hdr(beat_fields(beats[0])[0]))
        if hdr.fmt_type == TlpType.CPL:
            answers.append(hdr)
    return answers


def expect_answer(bench, requester, request, target, status, remaining, lower):
    cpl = Tlp.create_completion_for_tlp(request, PcieId.from_int(port_id(target)), False, status)
    cpl.byte_count = remaining % 4096
    cpl.lower_address = lower
    bench.expect("cpl", requester, ("answer", requester), cpl)


@cocotb.test()
async def decode_windows(dut):
    """Window decode of every source against the model, with some pairs disabled."""
    bench = await make_bench(dut, 1)
    bench.model.enable[1][2] = False
    bench.model.enable[3][0] = False
    await bench.write_settings()
    rng = bench.rng
    for _ in range(200):
        addresses = []
        for source in range(PORTS):
            target = rng.randrange(PORTS + 1)
            if target < PORTS:
                base, limit = window(target)
                address = rng.choice((base, limit, rng.randrange(base, limit)))
            else:
                address = rng.choice((0, 0x8000_0000, (PORTS + 2) << 32, window(0)[1] + 1,
                                      window(rng.randrange(PORTS))[0] - 0x1000))
            addresses.append(address)
        await FallingEdge(dut.clk_i)
        dut.decode_addr_i.value = sum(a << (64 * p) for p, a in enumerate(addresses))
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        hit = int(dut.decode_hit_o.value)
        allowed = int(dut.decode_allowed_o.value)
        target = int(dut.decode_target_o.value)
        for source, address in enumerate(addresses):
            want = bench.model.decode(source, address)
            got = (bool(hit >> source & 1), bool(allowed >> source & 1),
                   field(target, source, PORT_BITS))
            assert got[:2] == want[:2], f"source {source} address {address:x}: {got} {want}"
            if want[0]:
                assert got[2] == want[2], f"source {source} address {address:x}: {got} {want}"


@cocotb.test()
async def forward_every_pair(dut):
    """Posted and non-posted requests between every pair, and their completions routed back."""
    bench = await make_bench(dut, 2)
    for name in ("posted", "np", "cpl"):
        bench.ready_rate[name] = [0.7] * PORTS
    bench.respond = True
    tag = 0
    for source in range(PORTS):
        for target in range(PORTS):
            if source == target:
                continue
            for _ in range(4):
                bench.posted_write(source, target)
                request = bench.read_request(source, target, tag=tag)
                bench.send("np", source, request, target)
                bench.expect("np", target, source, request)
                tag += 1
    await bench.drain(20000)
    assert bench.retired == bench.numbered, f"retired {bench.retired} of {bench.numbered}"
    reads = sum(len(tlps) for tlps in bench.received["np"])
    writes = sum(len(tlps) for tlps in bench.received["posted"])
    completions = sum(len(tlps) for tlps in bench.received["cpl"])
    cocotb.log.info(f"{writes} writes, {reads} reads, {completions} completions forwarded")
    assert writes == reads == tag and completions >= reads
    assert bench.unexpected == [0] * PORTS
    assert bench.timeouts == [0] * PORTS
    for port in range(PORTS):
        assert not answer_of(bench, port)


@cocotb.test()
async def congested_egress_weights(dut):
    """Two sources into one congested egress: shares 1:1 and 1:7 follow the weights."""
    bench = await make_bench(dut, 3)
    bench.ready_rate["posted"] = [0.5] * PORTS
    for weights in ((1, 1), (1, 7)):
        bench.weights[0][1], bench.weights[0][2] = weights
        await bench.write_settings()
        for _ in range(700):
            bench.posted_write(1, 0, size=32)
            bench.posted_write(2, 0, size=32)
        await bench.run(100)
        start = len(bench.received["posted"][0])
        await bench.run(600)
        window_tlps = bench.received["posted"][0][start:]
        counts = [0, 0]
        for beats in window_tlps:
            rid = Tlp.unpack_header(int_to_hdr(beat_fields(beats[0])[0])).requester_id
            counts[0 if int(rid) == device_id(1) else 1] += 1
        total = sum(counts)
        share = counts[1] / total
        want = weights[1] / sum(weights)
        cocotb.log.info(f"weights {weights}: {counts} share {share:.3f}, model {want:.3f}")
        assert total > 250, f"egress too slow: {total} TLPs"
        assert abs(share - want) < 0.03, f"share {share:.3f} with weights {weights}"
        await bench.drain(20000)
    assert bench.retired == bench.numbered


@cocotb.test()
async def peer_read_reserve(dut):
    """A read is forwarded only once its worst case is reserved, and gives back what it left."""
    bench = await make_bench(dut, 4)
    bench.room[1] = 10
    # A 4 KiB read on a block boundary touches 64 blocks: 1024 DWs and 64 completions
    request = bench.read_request(1, 2, size=4096, tag=5, address=window(2)[0] + 0x1000)
    bench.send("np", 1, request, 2)
    bench.expect("np", 2, 1, request)
    await bench.run(100)
    assert not bench.received["np"][2], "read forwarded without its completion reservation"
    assert bench.reserve_asks[1] == []
    bench.room[1] = CPL_LINES
    await bench.drain()
    want = worst_case(request.address, request.length)
    assert want == (1024, 64)
    assert bench.reserve_asks[1] == [want], f"asked {bench.reserve_asks[1]}, model {want}"
    for cpl in bench.completions(request, 2):
        bench.send("cpl", 2, cpl)
        bench.expect("cpl", 1, 2, cpl)
    await bench.drain()
    assert (bench.reserved_dws[1], bench.reserved_tlps[1]) == (0, 0)
    # A 128-byte read at offset 0x20 touches three blocks but comes back in one completion, so
    # two completions go back through unused
    small = bench.read_request(1, 3, size=128, tag=6, address=window(3)[0] + 0x20)
    bench.send("np", 1, small, 3)
    bench.expect("np", 3, 1, small)
    await bench.drain()
    small_ask = worst_case(small.address, small.length)
    assert small_ask == (32, 3)
    assert bench.reserve_asks[1] == [want, small_ask], f"asked {bench.reserve_asks[1]}"
    for cpl in bench.completions(small, 3, whole=True):
        bench.send("cpl", 3, cpl)
        bench.expect("cpl", 1, 3, cpl)
    await bench.drain()
    assert (bench.reserved_dws[1], bench.reserved_tlps[1]) == (0, 0), "unused space kept"
    tiny = bench.read_request(1, 2, size=4, tag=7)
    bench.send("np", 1, tiny, 2)
    bench.expect("np", 2, 1, tiny)
    await bench.drain()
    tiny_ask = worst_case(tiny.address, tiny.length)
    assert bench.reserve_asks[1] == [want, small_ask, tiny_ask], f"asked {bench.reserve_asks[1]}"
    assert bench.unexpected == [0] * PORTS


@cocotb.test()
async def peer_read_target_dies(dut):
    """Timeout and target containment answer the requester, and late completions are dropped."""
    bench = await make_bench(dut, 5)
    # Timeout: CA for every byte, then the late completion is dropped
    request = bench.read_request(0, 1, size=256, tag=9, address=window(1)[0] + 0x40)
    bench.send("np", 0, request, 1)
    bench.expect("np", 1, 0, request)
    await bench.drain()
    expect_answer(bench, 0, request, 1, CplStatus.CA, 256, lower_address(request))
    await bench.tick([0], bench.timeout[0] - 1)
    assert not answer_of(bench, 0), "answered before the timeout"
    await bench.tick([0], 2)
    await bench.drain()
    assert bench.timeouts[0] == 1
    late = bench.completions(request, 1)
    for cpl in late:
        bench.send("cpl", 1, cpl)
    await bench.drain()
    assert bench.unexpected[1] == len(late), f"{bench.unexpected[1]} of {len(late)} dropped"

    # Target contained halfway: UR for the remaining bytes
    unexpected = bench.unexpected[2]
    request = bench.read_request(3, 2, size=512, tag=10, address=window(2)[0] + 0x100)
    bench.send("np", 3, request, 2)
    bench.expect("np", 2, 3, request)
    await bench.drain()
    cpls = bench.completions(request, 2)
    first = cpls[0]
    bench.send("cpl", 2, first)
    bench.expect("cpl", 3, 2, first)
    await bench.drain()
    sent = first.byte_count - cpls[1].byte_count
    bench.model.contained[2] = True
    expect_answer(bench, 3, request, 2, CplStatus.UR, 512 - sent,
                  (first.lower_address + sent) & 0x7F)
    await bench.drain()
    bench.model.contained[2] = False
    await bench.run(5)
    for cpl in cpls[1:]:
        bench.send("cpl", 2, cpl)
    await bench.drain()
    assert bench.unexpected[2] - unexpected == len(cpls) - 1
    assert bench.timeouts[3] == 0
    # Each answered entry kept one completion for its answer and gave back the rest
    for port in (0, 3):
        assert (bench.reserved_dws[port], bench.reserved_tlps[port]) == (0, 0), \
            f"port {port} still holds {bench.reserved_dws[port]} DWs, " \
            f"{bench.reserved_tlps[port]} completions"


@cocotb.test()
async def timeout_byte_enables(dut):
    """A read that times out is answered with CA for exactly the bytes its enables ask for,
    including sparse enables in one DW and a zero-length read."""
    bench = await make_bench(dut, 14)
    shapes = [(1, 0b0000, 0), (1, 0b1000, 0), (1, 0b0100, 0), (1, 0b0010, 0), (1, 0b1001, 0),
              (1, 0b0110, 0), (1, 0b0011, 0), (2, 0b1000, 0b0001), (2, 0b1100, 0b0011),
              (3, 0b1110, 0b0111), (5, 0b1111, 0b1111)]
    for tag, (dws, first_be, last_be) in enumerate(shapes):
        request = bench.read_request(0, 1, size=4, tag=20 + tag,
                                     address=window(1)[0] + 0x200 + 0x44 * tag)
        request.length = dws
        request.first_be = first_be
        request.last_be = last_be
        bench.send("np", 0, request, 1)
        bench.expect("np", 1, 0, request)
        await bench.drain()
        first, count = request_bytes(request)
        expect_answer(bench, 0, request, 1, CplStatus.CA, count, first & 0x7F)
        await bench.tick([0], bench.timeout[0] + 1)
        await bench.drain()
    assert bench.timeouts[0] == len(shapes)
    assert (bench.reserved_dws[0], bench.reserved_tlps[0]) == (0, 0), "reservation kept"


@cocotb.test()
async def requester_contained(dut):
    """A contained requester gets no answer and its whole reservation is given back."""
    bench = await make_bench(dut, 12)
    request = bench.read_request(0, 1, size=256, tag=3, address=window(1)[0] + 0x80)
    bench.send("np", 0, request, 1)
    bench.expect("np", 1, 0, request)
    await bench.drain()
    assert bench.reserve_asks[0] == [worst_case(request.address, request.length)]
    assert (bench.reserved_dws[0], bench.reserved_tlps[0]) == (64, 4)
    bench.model.contained[0] = True
    # The hand reaches the entry within ENTRIES cycles
    await bench.run(ENTRIES + 8)
    assert (bench.reserved_dws[0], bench.reserved_tlps[0]) == (0, 0), "reservation kept"
    bench.model.contained[0] = False
    await bench.run(5)
    assert not answer_of(bench, 0), "answered a contained requester"
    # The quarantined entry drops the late completions
    late = bench.completions(request, 1)
    for cpl in late:
        bench.send("cpl", 1, cpl)
    await bench.drain()
    assert bench.unexpected[1] == len(late)
    assert bench.timeouts == [0] * PORTS


@cocotb.test()
async def table_full(dut):
    """Every entry of a requester port holds a read, the next reads wait for an entry, and
    completions for every entry come back at once."""
    bench = await make_bench(dut, 14)
    requests = []
    for index in range(ENTRIES + 2):
        target = 1 + index % 3
        request = bench.read_request(0, target, size=64, tag=index,
                                     address=window(target)[0] + 0x40 * index)
        bench.send("np", 0, request, target)
        bench.expect("np", target, 0, request)
        requests.append((request, target))
    await bench.run(400)
    forwarded = sum(len(bench.received["np"][target]) for target in (1, 2, 3))
    assert forwarded == ENTRIES, f"{forwarded} reads forwarded with {ENTRIES} entries"
    assert len(bench.reserve_asks[0]) == ENTRIES, "a reservation asked for with no entry free"

    # One completion ends one entry, and exactly one waiting read takes it
    first, first_target = requests[0]
    for cpl in bench.completions(first, first_target, whole=True):
        bench.send("cpl", first_target, cpl)
        bench.expect("cpl", 0, first_target, cpl)
    await bench.run(200)
    forwarded = sum(len(bench.received["np"][target]) for target in (1, 2, 3))
    assert forwarded == ENTRIES + 1, f"{forwarded} reads forwarded after one entry ended"

    # Completions for every other entry, from three ports in the same cycles
    for request, target in requests[1:ENTRIES + 1]:
        for cpl in bench.completions(request, target):
            bench.send("cpl", target, cpl)
            bench.expect("cpl", 0, target, cpl)
    await bench.drain()
    last, last_target = requests[-1]
    for cpl in bench.completions(last, last_target):
        bench.send("cpl", last_target, cpl)
        bench.expect("cpl", 0, last_target, cpl)
    await bench.drain()
    assert bench.unexpected == [0] * PORTS and bench.timeouts == [0] * PORTS
    assert (bench.reserved_dws[0], bench.reserved_tlps[0]) == (0, 0), "reservation kept"


@cocotb.test()
async def table_target_dies(dut):
    """Every entry of a requester port waits for one target, which is contained: the hand
    answers all of them with UR, and the entries are free again after their quarantine."""
    bench = await make_bench(dut, 16)
    requests = []
    for index in range(ENTRIES):
        request = bench.read_request(0, 2, size=64, tag=index,
                                     address=window(2)[0] + 0x40 * index)
        bench.send("np", 0, request, 2)
        bench.expect("np", 2, 0, request)
        requests.append(request)
    await bench.drain()
    # The answers may leave in any order
    for index, request in enumerate(requests):
        cpl = Tlp.create_completion_for_tlp(request, PcieId.from_int(port_id(2)), False,
                                            CplStatus.UR)
        cpl.byte_count = 64
        cpl.lower_address = lower_address(request)
        bench.expect("cpl", 0, ("answer", index), cpl)
    bench.model.contained[2] = True
    # The hand passes every entry in ENTRIES cycles, and each answer follows its entry
    limit = ENTRIES + 16
    for cycles in range(1, limit + 1):
        await bench.cycle()
        if len(answer_of(bench, 0)) == ENTRIES:
            break
    assert len(answer_of(bench, 0)) == ENTRIES, \
        f"{len(answer_of(bench, 0))} of {ENTRIES} answers within {limit} cycles"
    cocotb.log.info(f"{ENTRIES} answers within {cycles} cycles of the containment")
    await bench.drain()
    assert (bench.reserved_dws[0], bench.reserved_tlps[0]) == (0, 0), "reservation kept"
    bench.model.contained[2] = False

    # Quarantined entries hold the table until the timeout has passed once more
    late = bench.read_request(0, 3, size=64, tag=100, address=window(3)[0])
    bench.send("np", 0, late, 3)
    bench.expect("np", 3, 0, late)
    await bench.run(200)
    assert not bench.received["np"][3], "a read took a quarantined entry"
    await bench.tick([0], bench.timeout[0] + 1)
    await bench.drain()
    for cpl in bench.completions(late, 3):
        bench.send("cpl", 3, cpl)
        bench.expect("cpl", 0, 3, cpl)
    await bench.drain()
    assert bench.unexpected == [0] * PORTS and bench.timeouts == [0] * PORTS


@cocotb.test()
async def tag_reuse_after_timeout(dut):
    """A tag reused while its timed-out read is quarantined: the late completion of the old
    read and the completions of the new one are dropped, and after the quarantine the tag
    works again."""
    bench = await make_bench(dut, 15)
    bench.timeout[0] = 4
    base = window(1)[0]
    old = bench.read_request(0, 1, size=128, tag=20, address=base + 0x40)
    bench.send("np", 0, old, 1)
    bench.expect("np", 1, 0, old)
    await bench.drain()
    expect_answer(bench, 0, old, 1, CplStatus.CA, 128, lower_address(old))
    await bench.tick([0], bench.timeout[0] + 1)
    await bench.drain()
    assert bench.timeouts[0] == 1

    # Same requester, tag, target, size and Lower Address, so every completion check passes
    new = bench.read_request(0, 1, size=128, tag=20, address=base + 0x1040)
    bench.send("np", 0, new, 1)
    bench.expect("np", 1, 0, new)
    await bench.drain()
    late = bench.completions(old, 1, whole=True)
    own = bench.completions(new, 1, whole=True)
    for cpl in late + own:
        bench.send("cpl", 1, cpl)
    await bench.drain()
    assert not bench.received["cpl"][0][1:], "a completion passed the quarantined entry"
    assert bench.unexpected[1] == len(late) + len(own)

    # The new read times out too, and once both quarantines are over the tag works again
    expect_answer(bench, 0, new, 1, CplStatus.CA, 128, lower_address(new))
    await bench.tick([0], bench.timeout[0] + 1)
    await bench.drain()
    assert bench.timeouts[0] == 2
    await bench.tick([0], bench.timeout[0] + 1)
    await bench.run(100)
    again = bench.read_request(0, 1, size=128, tag=20, address=base + 0x2040)
    bench.send("np", 0, again, 1)
    bench.expect("np", 1, 0, again)
    await bench.drain()
    for cpl in bench.completions(again, 1):
        bench.send("cpl", 1, cpl)
        bench.expect("cpl", 0, 1, cpl)
    await bench.drain()
    assert bench.unexpected[1] == len(late) + len(own)
    assert (bench.reserved_dws[0], bench.reserved_tlps[0]) == (0, 0), "reservation kept"


@cocotb.test()
async def bad_last_beat(dut):
    """A write or completion whose last beat is marked bad is dropped whole, and counts nothing."""
    bench = await make_bench(dut, 13)
    bench.posted_write(2, 0, size=256, expect=False)
    bench.inputs["posted"][2][-1] = (*bench.inputs["posted"][2][-1][:2], True)
    bench.posted_write(2, 0, size=64)
    request = bench.read_request(3, 1, size=128, tag=4, address=window(1)[0])
    bench.send("np", 3, request, 1)
    bench.expect("np", 1, 3, request)
    await bench.drain()
    assert bench.retired[2] == bench.numbered[2] == 2
    assert len(bench.received["posted"][0]) == 1
    cpl = bench.completions(request, 1, whole=True)[0]
    bench.send("cpl", 1, cpl, bad=True)
    await bench.drain()
    assert bench.unexpected == [0] * PORTS, "a bad completion counted as unexpected"
    assert not bench.received["cpl"][3]
    bench.send("cpl", 1, cpl)
    bench.expect("cpl", 3, 1, cpl)
    await bench.drain()
    assert (bench.reserved_dws[3], bench.reserved_tlps[3]) == (0, 0)


@cocotb.test()
async def completer_error_status(dut):
    """A UR completion from the target ends the entry, and later data for the tag is dropped."""
    bench = await make_bench(dut, 10)
    request = bench.read_request(2, 1, size=300, tag=11)
    bench.send("np", 2, request, 1)
    bench.expect("np", 1, 2, request)
    await bench.drain()
    cpl = Tlp.create_ur_completion_for_tlp(request, PcieId.from_int(device_id(1)))
    cpl.byte_count = request.get_be_byte_count()
    cpl.lower_address = 0
    bench.send("cpl", 1, cpl)
    bench.expect("cpl", 2, 1, cpl)
    await bench.drain()
    late = bench.completions(request, 1)
    for data in late:
        bench.send("cpl", 1, data)
    await bench.drain()
    assert bench.unexpected[1] == len(late)
    assert not answer_of(bench, 2)[1:], "the router answered a read its target had ended"


@cocotb.test()
async def disabled_pairs(dut):
    """A disabled pair drops posted requests and answers reads with UR."""
    bench = await make_bench(dut, 6)
    bench.model.enable[2][0] = False
    await bench.write_settings()
    bench.posted_write(2, 0, expect=False)
    request = bench.read_request(2, 0, size=64, tag=3)
    bench.send("np", 2, request, 0)
    expect_answer(bench, 2, request, 0, CplStatus.UR, request.get_be_byte_count(),
                  lower_address(request))
    bench.posted_write(2, 1)
    await bench.drain()
    assert not bench.received["posted"][0] and not bench.received["np"][0]
    assert bench.retired == bench.numbered


@cocotb.test()
async def containment_source_and_target(dut):
    """Contained targets drop writes and answer reads, a contained source's TLPs are dropped."""
    bench = await make_bench(dut, 7)
    bench.model.contained[3] = True
    bench.posted_write(0, 3, expect=False)
    request = bench.read_request(0, 3, size=100, tag=1)
    bench.send("np", 0, request, 3)
    expect_answer(bench, 0, request, 3, CplStatus.UR, 100, lower_address(request))
    bench.posted_write(0, 1)
    await bench.drain()
    assert not bench.received["posted"][3]
    bench.model.contained[3] = False

    # Source contained halfway through a write: nothing of it leaves, the egress keeps going
    bench.ready_rate["posted"] = [1.0] * PORTS
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64
    tlp.requester_id = PcieId.from_int(device_id(1))
    tlp.set_addr_be_data(window(2)[0], bytes(range(256)) * 2)
    beats = tlp_beats(tlp)
    bench.inputs["posted"][1].append((beats[:3], 2))
    bench.numbered[1] += 1
    await bench.run(10)
    bench.model.contained[1] = True
    await bench.run(10)
    bench.model.contained[1] = False
    for _ in range(5):
        bench.posted_write(3, 2)
    bench.posted_write(1, 2)
    await bench.drain()
    assert bench.retired == bench.numbered, f"retired {bench.retired} of {bench.numbered}"
    for beats_out in bench.received["posted"][2]:
        rid = Tlp.unpack_header(int_to_hdr(beat_fields(beats_out[0])[0])).requester_id
        assert int(rid) in (device_id(1), device_id(3))


@cocotb.test()
async def containment_fence_cycles(dut):
    """Ports are contained and released at random under writes, reads and completions. In no
    cycle does a first beat of a contained source or to a contained target leave, no TLP with a
    beat taken while its source was contained leaves, every write retires, and what leaves is the
    sent TLPs of each pair in order."""
    bench = await make_bench(dut, 15)
    rng = bench.rng
    bench.strict = False
    sent = {}
    completed = [0] * PORTS
    tags = [0] * PORTS
    changes = 0
    for _ in range(4000):
        for name in ("posted", "np", "cpl"):
            bench.ready_rate[name] = [rng.choice((0.5, 1.0)) for _ in range(PORTS)]
        if rng.random() < 0.2:
            source = rng.randrange(PORTS)
            target = rng.choice([p for p in range(PORTS) if p != source])
            tlp = bench.posted_write(source, target, size=rng.choice((4, 64, 128)), expect=False)
            sent.setdefault((source, target), []).append(tlp_beats(tlp))
        if rng.random() < 0.05:
            source = rng.randrange(PORTS)
            target = rng.choice([p for p in range(PORTS) if p != source])
            request = bench.read_request(source, target, tag=tags[source] % 256,
                                         size=rng.choice((4, 64, 256)))
            tags[source] += 1
            bench.send("np", source, request, target)
        # Completions for every read that reached its target, one or more per read
        for egress in range(PORTS):
            while completed[egress] < len(bench.received["np"][egress]):
                beats = bench.received["np"][egress][completed[egress]]
                request = Tlp.unpack_header(int_to_hdr(beat_fields(beats[0])[0]))
                for cpl in bench.completions(request, egress):
                    bench.send("cpl", egress, cpl)
                completed[egress] += 1
        if rng.random() < 0.08:
            port = rng.randrange(PORTS)
            bench.model.contained[port] = not bench.model.contained[port]
            changes += 1
        await bench.cycle()
    bench.model.contained = [False] * PORTS
    for _ in range(5000):
        await bench.cycle()
        if not any(any(q) for q in bench.inputs.values()) and \
                not any(any(c is not None for c in v) for v in bench.current.values()):
            break
    await bench.run(200)
    assert changes > 100
    assert not bench.leaks, f"first beats left across containment: {bench.leaks[:8]}"
    assert bench.retired == bench.numbered, f"retired {bench.retired} of {bench.numbered}"
    # A TLP is dropped whole if any of its beats was taken while its source was contained
    for name, tainted in bench.tainted.items():
        assert tainted, f"no {name} beat taken from a contained source"
        for egress in range(PORTS):
            for beats in bench.received[name][egress]:
                assert beats not in tainted, \
                    f"{name} TLP at port {egress} had a beat taken while its source was contained"
    delivered = 0
    for egress in range(PORTS):
        for source in range(PORTS):
            got = [beats for beats in bench.received["posted"][egress]
                   if Tlp.unpack_header(int_to_hdr(beat_fields(beats[0])[0])).requester_id
                   == PcieId.from_int(device_id(source))]
            want = iter(sent.get((source, egress), []))
            assert all(any(beats == candidate for candidate in want) for beats in got), \
                f"writes from {source} to {egress} out of order or changed"
            delivered += len(got)
    total = sum(len(tlps) for tlps in sent.values())
    assert 0 < delivered < total, f"{delivered} of {total} writes delivered"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset under traffic, then a write and a read in the first cycle after reset."""
    bench = await make_bench(dut, 8)
    for source in range(PORTS):
        for target in range(PORTS):
            if source != target:
                bench.posted_write(source, target)
                bench.send("np", source, bench.read_request(source, target), target)
    bench.strict = False
    await bench.run(25)
    await reset(bench)
    bench.strict = True
    # Pairs are disabled at reset: the write is dropped and the read answered with UR
    bench.posted_write(1, 0, size=64, expect=False)
    request = bench.read_request(2, 3, size=64, tag=7)
    bench.send("np", 2, request, 3)
    expect_answer(bench, 2, request, 3, CplStatus.UR, 64, lower_address(request))
    bench.drive()
    await ReadOnly()
    bench.check()
    await bench.drain()
    assert bench.retired == bench.numbered
    await bench.write_settings()
    bench.posted_write(1, 0, size=64)
    request = bench.read_request(2, 3, size=64, tag=8)
    bench.send("np", 2, request, 3)
    bench.expect("np", 3, 2, request)
    await bench.drain()
    assert bench.retired == bench.numbered


@cocotb.test()
async def register_block(dut):
    """Reset values, byte strobes, the diagonal and unmapped offsets of the register block."""
    bench = Bench(dut, random.Random(9))
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    bench.idle_inputs()
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
    await reset(bench)
    enable = [0] * PORTS
    weight = [sum(1 << (WEIGHT_BITS * s) for s in range(PORTS))] * PORTS
    reads = [(False, 4 * p, 0, 0xF) for p in range(PORTS)]
    reads += [(False, 0x20 + 4 * p, 0, 0xF) for p in range(PORTS)]
    bench.reg_ops.extend(reads)
    # Writes: all ones with the diagonal, a weight word with only its low byte strobed
    bench.reg_ops.append((True, 4 * 2, 0xFFFF_FFFF, 0xF))
    enable[2] = ((1 << PORTS) - 1) & ~(1 << 2)
    bench.reg_ops.append((True, 0x20 + 4 * 1, 0x7654_32F7, 0x1))
    weight[1] = (weight[1] & ~0xFF) | 0xF7
    bench.reg_ops.extend(reads)
    unmapped = [0x4 * PORTS, 0x20 + 4 * PORTS, 0x40, 0x80, 0xFC, 0x02]
    bench.reg_ops.extend((False, offset, 0, 0xF) for offset in unmapped)
    while bench.reg_ops or bench.reg_issued is not None:
        await bench.cycle()
    reset_enable = [0] * PORTS
    reset_weight = [sum(1 << (WEIGHT_BITS * s) for s in range(PORTS))] * PORTS
    want = [(4 * p, reset_enable[p], 0) for p in range(PORTS)]
    want += [(0x20 + 4 * p, reset_weight[p], 0) for p in range(PORTS)]
    want += [(4 * 2, None, 0), (0x24, None, 0)]
    want += [(4 * p, enable[p], 0) for p in range(PORTS)]
    want += [(0x20 + 4 * p, weight[p], 0) for p in range(PORTS)]
    want += [(offset, 0, 1) for offset in unmapped]
    assert len(bench.reg_reads) == len(want)
    for (offset, rdata, error), (want_offset, want_rdata, want_error) in zip(bench.reg_reads,
                                                                             want):
        assert offset == want_offset
        assert error == want_error, f"offset {offset:#x}: error {error}, model {want_error}"
        if want_rdata is not None:
            assert rdata == want_rdata, \
                f"offset {offset:#x}: read {rdata:#x}, model {want_rdata:#x}"


@cocotb.test()
async def random_traffic(dut):
    """Random writes and reads between random pairs, back-pressure and tight completion room."""
    bench = await make_bench(dut, 11)
    rng = bench.rng
    bench.respond = True
    # Room for the largest read (512 DWs in up to 33 blocks), but well below the buffer on some
    # ports
    largest = lines_bound(512, 33)
    bench.room = [rng.choice((largest + 3, largest + 15, CPL_LINES)) for _ in range(PORTS)]
    for egress in range(PORTS):
        for source in range(PORTS):
            bench.weights[egress][source] = rng.randrange(16)
    await bench.write_settings()
    tags = [0] * PORTS
    for _ in range(3000):
        for name in ("posted", "np", "cpl"):
            bench.ready_rate[name] = [rng.choice((0.3, 0.8, 1.0)) for _ in range(PORTS)]
        if rng.random() < 0.08:
            source = rng.randrange(PORTS)
            target = rng.choice([p for p in range(PORTS) if p != source])
            bench.posted_write(source, target)
        if rng.random() < 0.06:
            source = rng.randrange(PORTS)
            target = rng.choice([p for p in range(PORTS) if p != source])
            # Tags of one requester are never reused while the model may still expect them
            request = bench.read_request(source, target, tag=tags[source] % 256,
                                         size=rng.choice((4, 60, 64, 256, 700, 2048)))
            tags[source] += 1
            bench.send("np", source, request, target)
            bench.expect("np", target, source, request)
        await bench.cycle()
    await bench.drain(40000)
    assert bench.retired == bench.numbered
    assert bench.unexpected == [0] * PORTS and bench.timeouts == [0] * PORTS
    assert bench.reserved_dws == [0] * PORTS and bench.reserved_tlps == [0] * PORTS, \
        "reservations not given back"
