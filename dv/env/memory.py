"""Host memory behind the DMA master: failing addresses, and two slaves behind an interconnect."""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiResp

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


class TwoSlaveMemory:
    """Host memory as two AXI slaves behind an interconnect, driven on an AXI master's bus.

    Slave 0 owns the even granules and slave 1 the odd ones. Like many real interconnects it
    keeps one ID at one slave at a time: an AR whose ID still has reads open at the other slave
    waits, and holds its channel. AW does the same while serialize_writes is set. With it clear,
    writes of one ID go to both slaves at once and only their B responses are put back in AW
    order, as in the failing case of DR-21.

    A slave makes a write visible and answers it write_latency[slave] cycles after its last W
    beat, one write a cycle in its own order. A read's first beat leaves read_latency[slave]
    cycles after its AR, and each slave sends one beat a cycle. When both slaves have a beat
    ready they take turns, so R beats of reads at different slaves interleave. A slave with a
    read_depth holds at most that many reads, and refuses an AR beyond them until its oldest
    read has sent its last beat.
    """

    def __init__(self, dut, size, clock, reset, granule=4096, read_latency=(0, 0),
                 write_latency=(0, 0), serialize_writes=True, prefix="m_axi", error=None,
                 read_depth=(None, None)):
        self.dut = dut
        self.size = size
        self.clock = clock
        self.reset = reset
        self.granule = granule
        self.read_latency = list(read_latency)
        self.read_depth = list(read_depth)
        self.write_latency = list(write_latency)
        self.serialize_writes = serialize_writes
        self.prefix = prefix
        self.error = error
        self.data = bytearray(size)
        self.beat_bytes = len(self._signal("rdata")) // 8
        self.cycle = 0
        self.visible_log = []
        self.ar_log = []
        self.aw_log = []
        self.r_log = []
        self._clear()
        cocotb.start_soon(self._run())

    def _clear(self):
        self.writes = deque()
        self.w_beats = deque()
        self.open_writes = {}
        self.slave_write_free = [0, 0]
        self.b_pending = []
        self.b_current = None
        self.reads = [deque(), deque()]
        self.slave_read_free = [0, 0]
        self.open_reads = {}
        self.r_current = None
        self.r_turn = 0

    def _signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def _report(self, problem):
        if self.error is None:
            raise AssertionError(problem)
        self.error(problem)

    def slave(self, address):
        return (address // self.granule) & 1

    def read(self, address, length):
        return bytes(self.data[address:address + length])

    def write(self, address, data):
        self.data[address:address + len(data)] = data

    def mid_burst_switches(self):
        """R beats that follow a beat of another ID whose burst had not ended."""
        return sum(1 for previous, beat in zip(self.r_log, self.r_log[1:])
                   if beat[1] != previous[1] and not previous[2])

    @staticmethod
    def _blocked(table, ident, slave):
        return any(other != slave and count for other, count in table.get(ident, {}).items())

    def _idle_outputs(self):
        for name in ("awready", "wready", "bvalid", "arready", "rvalid"):
            self._signal(name).value = 0

    async def _run(self):
        sig = self._signal
        self._idle_outputs()
        while True:
            await FallingEdge(self.clock)
            self.cycle += 1

            # Everything in flight is dropped in reset, and the contents stay
            if not int(self.reset.value):
                self._clear()
                self._idle_outputs()
                continue

            aw_ready = 0
            if int(sig("awvalid").value):
                address = int(sig("awaddr").value) % self.size
                aw_ready = int(not (self.serialize_writes and self._blocked(
                    self.open_writes, int(sig("awid").value), self.slave(address))))
            sig("awready").value = aw_ready
            sig("wready").value = 1
            ar_ready = 0
            if int(sig("arvalid").value):
                address = int(sig("araddr").value) % self.size
                slave = self.slave(address)
                depth = self.read_depth[slave]
                full = depth is not None and len(self.reads[slave]) >= depth
                ar_ready = int(not full and not self._blocked(
                    self.open_reads, int(sig("arid").value), slave))
            sig("arready").value = ar_ready
            self._drive_b()
            self._drive_r()
            await ReadOnly()
            self._sample(aw_ready, ar_ready)

    def _sample(self, aw_ready, ar_ready):
        sig = self._signal

        # AW, with the granules of the same ID's writes still waiting for B
        if aw_ready and int(sig("awvalid").value):
            ident = int(sig("awid").value)
            address = int(sig("awaddr").value) % self.size
            slave = self.slave(address)
            waiting = [write for write in list(self.writes) + self.b_pending
                       if write["id"] == ident] + (
                [self.b_current] if self.b_current and self.b_current["id"] == ident else [])
            self.aw_log.append((self.cycle, ident, address,
                                {write["address"] // self.granule for write in waiting}))
            self.writes.append(dict(id=ident, address=address, beats=int(sig("awlen").value) + 1,
                                    slave=slave, data=[]))
            self.open_writes.setdefault(ident, {}).setdefault(slave, 0)
            self.open_writes[ident][slave] += 1

        # W beats follow AW order and may come ahead of their AW
        if int(sig("wvalid").value):
            self.w_beats.append((int(sig("wdata").value), int(sig("wstrb").value),
                                 int(sig("wlast").value)))
        while self.writes and self.w_beats:
            write = self.writes[0]
            beat = self.w_beats.popleft()
            write["data"].append(beat)
            last = len(write["data"]) == write["beats"]
            if beat[2] != last:
                self._report(f"DMA W beat {len(write['data']) - 1} of the burst at "
                             f"{write['address']:#x}: WLAST {beat[2]}")
            if last:
                self.writes.popleft()
                slave = write["slave"]
                visible = max(self.cycle + self.write_latency[slave],
                              self.slave_write_free[slave] + 1)
                self.slave_write_free[slave] = visible
                write["visible"] = visible
                self.b_pending.append(write)

        if self.b_current is not None and int(sig("bready").value):
            write = self.b_current
            self.b_current = None
            self.open_writes[write["id"]][write["slave"]] -= 1

        if ar_ready and int(sig("arvalid").value):
            ident = int(sig("arid").value)
            address = int(sig("araddr").value) % self.size
            slave = self.slave(address)
            beats = int(sig("arlen").value) + 1
            start = max(self.cycle + self.read_latency[slave], self.slave_read_free[slave])
            self.slave_read_free[slave] = start + beats
            self.reads[slave].append(dict(id=ident, address=address, beats=beats, sent=0,
                                          start=start))
            self.open_reads.setdefault(ident, {}).setdefault(slave, 0)
            self.open_reads[ident][slave] += 1
            self.ar_log.append((self.cycle, ident, address, beats))

        if self.r_current is not None and int(sig("rready").value):
            slave, read = self.r_current
            self.r_current = None
            self.r_log.append((self.cycle, read["id"], int(read["sent"] + 1 == read["beats"])))
            read["sent"] += 1
            if read["sent"] == read["beats"]:
                self.reads[slave].popleft()
                self.open_reads[read["id"]][slave] -= 1
        self._perform()

    def _perform(self):
        """Writes reach memory at their visible cycle, in each slave's order."""
        for write in self.b_pending:
            if write.get("done") or write["visible"] > self.cycle:
                continue
            write["done"] = True
            for index, (data, strobe, _) in enumerate(write["data"]):
                base = write["address"] - write["address"] % self.beat_bytes
                base += index * self.beat_bytes
                for lane in range(self.beat_bytes):
                    if strobe >> lane & 1:
                        self.data[(base + lane) % self.size] = (data >> (8 * lane)) & 0xFF
            self.visible_log.append((self.cycle, write["address"], write["id"]))

    def _drive_b(self):
        sig = self._signal
        if self.b_current is None:
            # B responses of one ID leave in AW order, whatever order the slaves finish in
            seen = set()
            for write in self.b_pending:
                if write["id"] in seen:
                    continue
                seen.add(write["id"])
                if write.get("done"):
                    self.b_current = write
                    self.b_pending.remove(write)
                    break
        if self.b_current is not None:
            sig("bvalid").value = 1
            sig("bid").value = self.b_current["id"]
            sig("bresp").value = 0
        else:
            sig("bvalid").value = 0

    def _drive_r(self):
        sig = self._signal
        if self.r_current is None:
            for turn in range(2):
                slave = (self.r_turn + turn) % 2
                queue = self.reads[slave]
                if queue and queue[0]["start"] + queue[0]["sent"] <= self.cycle:
                    self.r_current = (slave, queue[0])
                    self.r_turn = 1 - slave
                    break
        if self.r_current is None:
            sig("rvalid").value = 0
            return
        _, read = self.r_current
        base = read["address"] - read["address"] % self.beat_bytes
        base += read["sent"] * self.beat_bytes
        value = int.from_bytes(self.read(base % self.size, self.beat_bytes), "little")
        sig("rvalid").value = 1
        sig("rid").value = read["id"]
        sig("rdata").value = value
        sig("rresp").value = 0
        sig("rlast").value = int(read["sent"] + 1 == read["beats"])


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
