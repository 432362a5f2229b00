"""Host memory behind the DMA master: failing addresses, and two slaves behind an interconnect."""

from collections import defaultdict, deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiResp
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink
from cocotbext.axi.memory import Memory

from model.dma import PORT_BITS, DmaRules


class FaultyMemory:
    """Makes chosen addresses of a cocotbext-axi AxiRam fail. A failing beat answers SLVERR,
    or DECERR while decode_error is set, on R and on B."""

    def __init__(self, ram, fails):
        self.fails = fails
        self.decode_error = False
        self.read_errors = 0
        self.write_errors = 0
        read_if = ram.read_if
        write_if = ram.write_if
        plain_read = read_if._read
        plain_write = write_if._write

        # AxiRam turns an exception in its access into SLVERR on that beat
        async def read(address, length):
            if self.fails(address):
                self.read_errors += 1
                raise ValueError(f"read at {address:#x} fails")
            return await plain_read(address, length)

        async def write(address, data):
            if self.fails(address):
                self.write_errors += 1
                raise ValueError(f"write at {address:#x} fails")
            await plain_write(address, data)

        read_if._read = read
        write_if._write = write

        send_r = read_if.r_channel.send
        send_b = write_if.b_channel.send

        async def send_r_with(beat):
            if self.decode_error and int(beat.rresp) == AxiResp.SLVERR:
                beat.rresp = AxiResp.DECERR
            await send_r(beat)

        async def send_b_with(response):
            if self.decode_error and int(response.bresp) == AxiResp.SLVERR:
                response.bresp = AxiResp.DECERR
            await send_b(response)

        read_if.r_channel.send = send_r_with
        write_if.b_channel.send = send_b_with


class Burst:
    __slots__ = ("id", "address", "beats", "slave", "ready", "ops", "done")

    def __init__(self, ident, address, beats, slave, ready):
        self.id = ident
        self.address = address
        self.beats = beats
        self.slave = slave
        self.ready = ready
        self.ops = []
        self.done = -1


class TwoSlaveMemory(Memory):
    """Host memory as two AXI slaves behind an interconnect, on the DMA master's bus.

    The interconnect sends a burst to the slave that `select(address)` names. Like many real
    interconnects it keeps one ID at one slave at a time: a burst whose ID still has responses
    outstanding at the other slave waits at the head of its address channel, and every later
    burst waits behind it. With serialize_writes clear, writes of one ID go to both slaves at
    once and only their B responses are put back in AW order, as in the failing case of DR-21.

    A slave answers a read `read_latency[slave]` cycles after its AR, and makes a write visible
    and answers it `write_latency[slave]` cycles after its last W beat, in order and pipelined.
    The R channel carries one beat a cycle with no interleaving inside a burst.
    """

    def __init__(self, tb, size=1 << 20, select=None, read_latency=(0, 0), write_latency=(0, 0),
                 serialize_writes=True):
        super().__init__(size)
        dut = tb.dut
        self.tb = tb
        self.beat_bytes = tb.build.beat_bytes
        self.select = select if select is not None else (lambda address: (address >> 12) & 1)
        self.read_latency = list(read_latency)
        self.write_latency = list(write_latency)
        self.serialize_writes = serialize_writes
        bus = AxiBus.from_prefix(dut, "m_axi")
        clock, reset = dut.clk, dut.rst_n
        self.ar = AxiARSink(bus.read.ar, clock, reset, False)
        self.r = AxiRSource(bus.read.r, clock, reset, False)
        self.aw = AxiAWSink(bus.write.aw, clock, reset, False)
        self.w = AxiWSink(bus.write.w, clock, reset, False)
        self.b = AxiBSource(bus.write.b, clock, reset, False)
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.queue_occupancy_limit = 2
        self.reads = [deque(), deque()]
        self.writes = [deque(), deque()]
        self.b_order = defaultdict(deque)
        self.read_open = {}
        self.write_open = {}
        self.waits = []
        self.visible = []
        tb.clock.samplers.append(self._step)
        cocotb.start_soon(self._take_ar())
        cocotb.start_soon(self._take_aw())
        cocotb.start_soon(self._send_r())
        cocotb.start_soon(self._send_b())

    # One ID at one slave at a time
    @staticmethod
    def _blocked(table, ident, slave):
        entry = table.get(ident)
        return entry is not None and entry[0] != slave and entry[1] > 0

    @staticmethod
    def _open(table, ident, slave):
        entry = table.get(ident)
        count = entry[1] if entry is not None and entry[0] == slave else 0
        table[ident] = (slave, count + 1)

    @staticmethod
    def _close(table, ident):
        slave, count = table[ident]
        table[ident] = (slave, count - 1)

    async def _wait_turn(self, table, ident, slave, channel):
        start = self.tb.cycle
        edge = RisingEdge(self.tb.dut.clk)
        while self._blocked(table, ident, slave):
            await edge
        if self.tb.cycle > start:
            self.waits.append((channel, ident, slave, start, self.tb.cycle))

    async def _take_ar(self):
        while True:
            ar = await self.ar.recv()
            ident = int(ar.arid)
            address = int(ar.araddr)
            slave = self.select(address)
            await self._wait_turn(self.read_open, ident, slave, "AR")
            self._open(self.read_open, ident, slave)
            self.reads[slave].append(Burst(ident, address, int(ar.arlen) + 1, slave,
                                           self.tb.cycle + self.read_latency[slave]))

    async def _take_aw(self):
        while True:
            aw = await self.aw.recv()
            ident = int(aw.awid)
            address = int(aw.awaddr)
            slave = self.select(address)
            if self.serialize_writes:
                await self._wait_turn(self.write_open, ident, slave, "AW")
                self._open(self.write_open, ident, slave)
            burst = Burst(ident, address, int(aw.awlen) + 1, slave, 0)
            self.b_order[ident].append(burst)

            # W beats follow AW order. The bytes become visible when the slave answers.
            aligned = address - address % self.beat_bytes
            for index in range(burst.beats):
                w = await self.w.recv()
                strobe = int(w.wstrb)
                data = int(w.wdata).to_bytes(self.beat_bytes, "little")
                base = aligned + index * self.beat_bytes
                burst.ops += [((base + lane) % self.size, data[lane])
                              for lane in range(self.beat_bytes) if strobe >> lane & 1]
                if bool(int(w.wlast)) != (index == burst.beats - 1):
                    self.tb.model.error(f"DMA W beat {index} of the burst at {address:#x}: "
                                        f"WLAST {int(w.wlast)}")
            burst.ready = self.tb.cycle + self.write_latency[slave]
            self.writes[slave].append(burst)

    def _oldest_ready(self, queues):
        now = self.tb.cycle
        ready = [queue[0] for queue in queues if queue and queue[0].ready <= now]
        return min(ready, key=lambda burst: burst.ready) if ready else None

    async def _send_r(self):
        edge = RisingEdge(self.tb.dut.clk)
        while True:
            burst = self._oldest_ready(self.reads)
            if burst is None:
                await edge
                continue
            aligned = burst.address - burst.address % self.beat_bytes
            for index in range(burst.beats):
                beat = self.r._transaction_obj()
                beat.rid = burst.id
                beat.rdata = int.from_bytes(self.read(aligned + index * self.beat_bytes,
                                                      self.beat_bytes), "little")
                beat.rresp = AxiResp.OKAY
                beat.rlast = int(index == burst.beats - 1)
                await self.r.send(beat)
            self.reads[burst.slave].popleft()

    async def _send_b(self):
        edge = RisingEdge(self.tb.dut.clk)
        while True:
            heads = [queue[0] for queue in self.b_order.values() if queue and queue[0].done >= 0]
            if not heads:
                await edge
                continue
            burst = min(heads, key=lambda head: head.done)
            response = self.b._transaction_obj()
            response.bid = burst.id
            response.bresp = AxiResp.OKAY
            self.b_order[burst.id].popleft()
            await self.b.send(response)

    def _step(self, cycle):
        # Each slave finishes its writes in order, and a finished write is visible at once
        for queue in self.writes:
            while queue and queue[0].ready <= cycle:
                burst = queue.popleft()
                for address, value in burst.ops:
                    self.mem[address] = value
                burst.done = cycle
                self.visible.append((cycle, burst.address, burst.beats))

        # An ID's responses are back when the master takes RLAST or B
        dut = self.tb.dut
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) \
                and int(dut.m_axi_rlast.value):
            self._close(self.read_open, int(dut.m_axi_rid.value))
        if self.serialize_writes and int(dut.m_axi_bvalid.value) \
                and int(dut.m_axi_bready.value):
            self._close(self.write_open, int(dut.m_axi_bid.value))


def watch_dma_rules(tb):
    """Check every DMA master handshake against DmaRules, with DMA_CTRL from the register
    model."""
    dut = tb.dut
    slots = 1 << (len(dut.m_axi_arid) - PORT_BITS)
    rules = DmaRules(tb.build, slots, lambda: tb.model.registers.dma_ctrl, tb.model.error,
                     tb.build.beat_bytes)

    def step(cycle):
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            rules.on_ar(int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value),
                        int(dut.m_axi_arlen.value), int(dut.m_axi_arsize.value),
                        int(dut.m_axi_arburst.value), cycle)
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) \
                and int(dut.m_axi_rlast.value):
            rules.on_r_last(int(dut.m_axi_rid.value), cycle)
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            rules.on_aw(int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                        int(dut.m_axi_awlen.value), int(dut.m_axi_awsize.value),
                        int(dut.m_axi_awburst.value), cycle)
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            rules.on_b(int(dut.m_axi_bid.value), cycle)

    tb.clock.samplers.append(step)
    return rules
