"""Bench of the inbound path: TLP drivers, host memory, completion and record monitors."""

import logging
import random
import struct
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.pcie.core.tlp import Tlp

from env.memory import FaultyMemory
from env.tlp_codec import header_bytes, header_int
from ib_model import HostMemory

MEM_SIZE = 1 << 20
RESERVE_DWS = 2048
RESERVE_TLPS = 64
MAX_CPL_DWS = 128
POSTED, NONPOSTED = 0, 1

PORT_INPUTS = ("port_i", "requester_id_i", "max_payload_i", "contained_i", "dma_enable_i",
               "dma_base_i", "dma_limit_i", "msi_enable_i", "msi_base_i", "msi_limit_i",
               "write_order_i", "granule_i",
               "rx_valid_i", "rx_hdr_i", "rx_data_i", "rx_sop_i", "rx_eop_i", "rx_dw_count_i",
               "host_cpl_ready_i", "cpl_ready_i", "grant_i", "msg_ready_i")

PULSES = ("malformed_o", "unsupported_o", "poisoned_o", "late_o", "engine_unsupported_o",
          "axi_error_o", "write_error_o", "msg_err_cor_o", "msg_err_nonfatal_o", "msg_err_fatal_o")


def pack_beats(hdr, dws, beat_dws):
    """Beats of one TLP on the receive stream, payload from DW lane 0."""
    if not dws:
        return [(hdr, 0, 1, 1, 0)]
    beats = []
    for start in range(0, len(dws), beat_dws):
        chunk = dws[start:start + beat_dws]
        value = 0
        for lane, dw in enumerate(chunk):
            value |= dw << (32 * lane)
        beats.append((hdr, value, int(start == 0), int(start + beat_dws >= len(dws)),
                      len(chunk)))
    return beats


def tlp_beats(tlp, beat_dws):
    hdr = header_int(tlp.pack_header())
    data = bytes(tlp.data) if tlp.has_data() else b""
    dws = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(len(data) // 4)]
    return pack_beats(hdr, dws, beat_dws)


class PortBench:
    """One port: receive driver, completion sink with the reservation model, record sink."""

    def __init__(self, env, handle, index):
        self.env = env
        self.dut = handle
        self.index = index
        self.requester_id = 0x0100 + (index << 3)
        self.mps_code = 2
        self.tx = deque()
        self.beat = None
        self.gap = 0.0
        self.cpl_ready_rate = 1.0
        self.msg_ready_rate = 1.0
        self.reserved_dws = 0
        self.reserved_tlps = 0
        self.cpls = []
        self.cpl_beats = []
        self.records = []
        self.pulses = {name: 0 for name in PULSES}
        self.pulse_cycles = {name: [] for name in PULSES}
        self.eop_cycles = []
        self.take = [[0, 0], [0, 0]]
        self.release = [[0, 0], [0, 0]]
        self.cpl_busy_cycles = 0
        self.first_cpl_cycle = None
        self.last_cpl_cycle = None
        self.record_hook = None
        self.rx_accepted = 0
        self.hold_grants = False

    def idle(self):
        dut = self.dut
        for name in PORT_INPUTS:
            getattr(dut, name).value = 0
        dut.port_i.value = self.index
        dut.requester_id_i.value = self.requester_id
        dut.max_payload_i.value = self.mps_code
        dut.dma_enable_i.value = 1
        dut.dma_base_i.value = 0
        dut.dma_limit_i.value = (1 << 64) - 1
        dut.host_cpl_ready_i.value = 1
        dut.granule_i.value = 4

    def set_mps(self, code):
        self.mps_code = code
        self.dut.max_payload_i.value = code

    def busy_share(self):
        """Share of the cycles from the first to the last completion beat that carried one."""
        span = self.last_cpl_cycle - self.first_cpl_cycle + 1
        return self.cpl_busy_cycles / span, span

    def send(self, tlp_or_beats):
        if isinstance(tlp_or_beats, Tlp):
            beats = tlp_beats(tlp_or_beats, self.env.beat_dws)
        else:
            beats = tlp_or_beats
        self.tx.extend(beats)

    def drive(self, rng):
        dut = self.dut
        if self.beat is None and self.tx and rng.random() >= self.gap:
            self.beat = self.tx.popleft()
        if self.beat is not None:
            hdr, data, sop, eop, count = self.beat
            dut.rx_valid_i.value = 1
            dut.rx_hdr_i.value = hdr
            dut.rx_data_i.value = data
            dut.rx_sop_i.value = sop
            dut.rx_eop_i.value = eop
            dut.rx_dw_count_i.value = count
        else:
            dut.rx_valid_i.value = 0
        dut.cpl_ready_i.value = int(rng.random() < self.cpl_ready_rate)
        dut.msg_ready_i.value = int(rng.random() < self.msg_ready_rate)
        # The ordering queues' grant is a flop that says a completion of the largest payload
        # fits, whether or not one is shown, and a reservation is taken with it
        grant = 0
        if not self.hold_grants:
            grant = int(self.reserved_dws + MAX_CPL_DWS <= RESERVE_DWS and
                        self.reserved_tlps + 1 <= RESERVE_TLPS)
        dut.grant_i.value = grant

    def sample(self, cycle):
        dut = self.dut
        if int(dut.rx_valid_i.value) and int(dut.rx_ready_o.value):
            self.beat = None
            self.rx_accepted += 1
            if int(dut.rx_eop_i.value):
                self.eop_cycles.append(cycle)
        if int(dut.reserve_valid_o.value) and int(dut.grant_i.value):
            dws = int(dut.reserve_dws_o.value)
            tlps = int(dut.reserve_tlps_o.value)
            assert tlps == 1 and dws <= MAX_CPL_DWS, f"reservation of {dws} DWs and {tlps} TLPs"
            self.reserved_dws += dws
            self.reserved_tlps += tlps
        if int(dut.cpl_valid_o.value) and int(dut.cpl_ready_i.value):
            self.cpl_busy_cycles += 1
            if self.first_cpl_cycle is None:
                self.first_cpl_cycle = cycle
            self.last_cpl_cycle = cycle
            sop = int(dut.cpl_sop_o.value)
            count = int(dut.cpl_dw_count_o.value)
            if sop:
                assert not self.cpl_beats, "completion sop inside a completion"
                self.cpl_hdr = int(dut.cpl_hdr_o.value)
            else:
                assert self.cpl_beats, "completion beat without sop"
            data = int(dut.cpl_data_o.value)
            self.cpl_beats.extend((data >> (32 * lane)) & 0xFFFFFFFF for lane in range(count))
            self.reserved_dws -= count
            assert self.reserved_dws >= 0, "completion data beyond its reservation"
            if int(dut.cpl_eop_o.value):
                tlp = Tlp.unpack_header(header_bytes(self.cpl_hdr))
                payload = b"".join(struct.pack("<L", dw) for dw in self.cpl_beats)
                self.cpls.append((tlp, payload, cycle))
                self.cpl_beats = []
                self.reserved_tlps -= 1
                assert self.reserved_tlps >= 0, "more completions than reserved"
        if int(dut.msg_valid_o.value) and int(dut.msg_ready_i.value):
            record = dict(kind=int(dut.msg_kind_o.value), port=int(dut.msg_port_o.value),
                          requester_id=int(dut.msg_requester_id_o.value),
                          address=int(dut.msg_address_o.value),
                          data=int(dut.msg_data_o.value))
            self.records.append(record)
            if self.record_hook is not None:
                self.record_hook(record)
        for name in PULSES:
            if int(getattr(dut, name).value):
                self.pulses[name] += 1
                self.pulse_cycles[name].append(cycle)
        if int(dut.take_valid_o.value):
            klass = int(dut.take_class_o.value)
            if klass < 2:
                self.take[klass][0] += 1
                self.take[klass][1] += int(dut.take_data_o.value)
        if int(dut.release_valid_o.value):
            klass = int(dut.release_class_o.value)
            self.release[klass][0] += 1
            self.release[klass][1] += int(dut.release_data_o.value)

    def quiet(self):
        return not self.tx and self.beat is None


class InboundEnv:
    def __init__(self, top, seed, data_bits=512):
        self.top = top
        self.rng = random.Random(seed)
        self.beat_dws = data_bits // 32
        self.ports = [PortBench(self, top.u_port0, 0), PortBench(self, top.u_port1, 1)]
        self.cycle = 0
        self.ram = None
        self.memory = HostMemory(MEM_SIZE)
        self.beat_bytes = data_bits // 8
        self.bad_beats = set()
        self.faults = None

    async def start(self, memory=None):
        top = self.top
        top.rst_ni.value = 0
        top.clk_i.value = 0
        top.weight_i.value = 0
        for port in self.ports:
            port.idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(top.clk_i, 2, unit="ns").start(start_high=False))
        if memory is None:
            self.ram = AxiRam(AxiBus.from_prefix(top, "m_axi"), top.clk_i, top.rst_ni,
                              reset_active_level=False, size=MEM_SIZE)
            for name in ("cocotb.tb_inbound.m_axi", ):
                logging.getLogger(name).setLevel(logging.WARNING)
            self.ram.write_if.log.setLevel(logging.WARNING)
            self.ram.read_if.log.setLevel(logging.WARNING)
            self.faults = FaultyMemory(
                self.ram, lambda address: (address % MEM_SIZE) // self.beat_bytes in self.bad_beats)
        else:
            self.ram = memory
        data = bytes(self.rng.getrandbits(8) for _ in range(MEM_SIZE))
        self.ram.write(0, data)
        self.memory.write(0, data)
        await self.reset()
        cocotb.start_soon(self.run())

    async def reset(self, cycles=4):
        top = self.top
        top.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(top.clk_i)
        await FallingEdge(top.clk_i)
        top.rst_ni.value = 1

    def set_pause(self, rate):
        """Random throttling on every AXI channel of host memory."""
        rng = random.Random(self.rng.getrandbits(32))

        def generator():
            while True:
                yield rng.random() < rate

        for channel in (self.ram.write_if.aw_channel, self.ram.write_if.w_channel,
                        self.ram.write_if.b_channel, self.ram.read_if.ar_channel,
                        self.ram.read_if.r_channel):
            if rate:
                channel.set_pause_generator(generator())
            else:
                channel.clear_pause_generator()

    async def run(self):
        while True:
            await FallingEdge(self.top.clk_i)
            if int(self.top.rst_ni.value):
                for port in self.ports:
                    port.drive(self.rng)
            await ReadOnly()
            self.cycle += 1
            if int(self.top.rst_ni.value):
                for port in self.ports:
                    port.sample(self.cycle)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.top.clk_i)

    async def drain(self, limit=20000, settle=60):
        """Wait until every driver is empty and the block has been quiet for a while."""
        quiet = 0
        for _ in range(limit):
            await RisingEdge(self.top.clk_i)
            busy = int(self.top.busy_o.value) or any(
                int(port.dut.completer_busy_o.value) for port in self.ports)
            if all(port.quiet() for port in self.ports) and not busy:
                quiet += 1
                if quiet >= settle:
                    return
            else:
                quiet = 0
        state = []
        for port in self.ports:
            engine = port.dut.u_engine
            state.append(dict(tx=len(port.tx), beat=port.beat is not None,
                              ready=int(port.dut.rx_ready_o.value),
                              posted=int(engine.pe_valid_q.value),
                              np=int(engine.nd_valid_q.value),
                              reserve=int(port.dut.reserve_valid_o.value),
                              msg=int(port.dut.msg_valid_o.value)))
        raise AssertionError(f"inbound path did not drain: {state}, "
                             f"busy {int(self.top.busy_o.value)}")
