"""Host memory of two slaves, interleaved by granule, behind an AXI interconnect model."""

from collections import deque

from cocotb.triggers import FallingEdge, ReadOnly


class TwoSlaveMemory:
    """Slave 0 owns the even granules and slave 1 the odd ones.

    With serialize set, the interconnect lets one ID reach one slave at a time: an AW or AR
    whose ID has transactions open at the other slave waits, and holds its channel. Without it,
    same-ID writes go to both slaves at once and only their B responses are put back in
    order. A write becomes visible at its slave b_latency cycles after its last W beat, in the
    slave's order, and its B leaves then. A read's first beat leaves read_latency cycles after
    its AR, and each slave sends one beat per cycle.
    """

    def __init__(self, top, size, granule=4096, read_latency=(20, 20), b_latency=(2, 2),
                 serialize=True, prefix="m_axi"):
        self.top = top
        self.size = size
        self.granule = granule
        self.read_latency = list(read_latency)
        self.b_latency = list(b_latency)
        self.serialize = serialize
        self.prefix = prefix
        self.data = bytearray(size)
        self.beat_bytes = len(self._signal("rdata")) // 8
        self.cycle = 0
        self.writes = deque()
        self.w_beats = deque()
        self.open_writes = {}
        self.visible_log = []
        self.slave_write_free = [0, 0]
        self.b_pending = []
        self.b_current = None
        self.reads = [deque(), deque()]
        self.slave_read_free = [0, 0]
        self.open_reads = {}
        self.r_current = None
        self.r_turn = 0
        self.ar_log = []
        self.aw_log = []
        self.r_log = []

    def _signal(self, name):
        return getattr(self.top, f"{self.prefix}_{name}")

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

    def _blocked(self, table, ident, slave):
        return self.serialize and any(other != slave and count
                                      for other, count in table.get(ident, {}).items())

    async def run(self):
        sig = self._signal
        for name in ("awready", "wready", "bvalid", "arready", "rvalid"):
            sig(name).value = 0
        while True:
            await FallingEdge(self.top.clk_i)
            self.cycle += 1
            if not int(self.top.rst_ni.value):
                continue
            aw_ready = 0
            if int(sig("awvalid").value):
                address = int(sig("awaddr").value) % self.size
                aw_ready = int(not self._blocked(self.open_writes, int(sig("awid").value),
                                                 self.slave(address)))
            sig("awready").value = aw_ready
            sig("wready").value = 1
            ar_ready = 0
            if int(sig("arvalid").value):
                address = int(sig("araddr").value) % self.size
                ar_ready = int(not self._blocked(self.open_reads, int(sig("arid").value),
                                                 self.slave(address)))
            sig("arready").value = ar_ready
            self._drive_b()
            self._drive_r()
            await ReadOnly()
            self._sample(aw_ready, ar_ready)

    def _sample(self, aw_ready, ar_ready):
        sig = self._signal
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
        if int(sig("wvalid").value):
            self.w_beats.append((int(sig("wdata").value), int(sig("wstrb").value),
                                 int(sig("wlast").value)))
        while self.writes and self.w_beats:
            write = self.writes[0]
            write["data"].append(self.w_beats.popleft())
            if len(write["data"]) == write["beats"]:
                self.writes.popleft()
                slave = write["slave"]
                visible = max(self.cycle + self.b_latency[slave],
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
            # Same-ID B responses leave in AW order, whatever order the slaves finish in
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
