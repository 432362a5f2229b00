"""Host write side: AW and W with chosen strobes through cocotbext-axi's channels, B taken back."""

from collections import defaultdict, deque

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge

from model.frontend import BURST_INCR, beat_addresses
from model.writes import AwRecord


class WriteHandle:
    """One AXI write burst as the test sent it."""

    def __init__(self, address, beats, awid, size, burst, data, strobes):
        self.address = address
        self.awid = awid
        self.size = size
        self.burst = burst
        self.len = beats - 1
        self.data = data
        self.strobes = strobes
        self.done = Event()
        self.resp = None
        self.w_sent = False

    def written(self, beat_bytes):
        """Byte address to value for every strobed byte, later beats winning."""
        record = AwRecord(self.awid, self.address, self.len, self.size, self.burst)
        result = {}
        for (lo, hi), data, strobe in zip(beat_addresses(record), self.data, self.strobes):
            for address in range(lo, hi + 1):
                lane = address % beat_bytes
                if strobe >> lane & 1:
                    result[address] = (data >> (8 * lane)) & 0xFF
        return result


class HostWriter:
    """Sends write bursts on the host slave through the AxiMaster's own AW, W and B channels.

    cocotbext-axi builds strobes from address and length only, so the bursts are put on its
    channel drivers directly, and the B task it starts at every reset release is replaced by
    ours, which hands each B to the oldest burst of its ID."""

    def __init__(self, tb):
        self.tb = tb
        write_if = tb.host.write_if
        self.write_if = write_if
        self.aw = write_if.aw_channel
        self.w = write_if.w_channel
        self.b = write_if.b_channel
        self.beat_bytes = tb.build.beat_bytes
        self.outstanding = defaultdict(deque)
        self.handles = []
        self.aw_pending = deque()
        self.w_pending = deque()
        self.aw_wake = Event()
        self.w_wake = Event()
        cocotb.start_soon(self._feed(self.aw, self.aw_pending, self.aw_wake))
        cocotb.start_soon(self._feed(self.w, self.w_pending, self.w_wake))
        if write_if._process_write_resp_cr is not None:
            write_if._process_write_resp_cr.kill()
        write_if._process_write_resp = self._take_b
        write_if._process_write_resp_cr = cocotb.start_soon(self._take_b())

    def reset_state(self):
        """Drop every burst in flight, including those already queued in the channel drivers,
        so nothing from before a reset is offered after it."""
        self.outstanding.clear()
        self.aw_pending.clear()
        self.w_pending.clear()
        self.aw.clear()
        self.w.clear()

    # The channel drivers hold two beats, so the rest of a test's traffic waits here
    async def _feed(self, channel, pending, wake):
        edge = RisingEdge(self.tb.dut.clk)
        while True:
            if not pending:
                wake.clear()
                await wake.wait()
            elif channel.full():
                await edge
            else:
                channel.send_nowait(pending.popleft())

    async def _take_b(self):
        while True:
            b = await self.b.recv()
            bid = int(b.bid)
            queue = self.outstanding.get(bid)
            if not queue:
                continue
            handle = queue.popleft()
            handle.resp = int(b.bresp)
            handle.done.set()

    def make(self, address, beats, awid=0, size=None, burst=BURST_INCR, data=None, strobes=None):
        size = self.beat_bytes.bit_length() - 1 if size is None else size
        record = AwRecord(awid, address, beats - 1, size, burst)
        lanes = []
        for lo, hi in beat_addresses(record):
            mask = 0
            for address_byte in range(lo, hi + 1):
                mask |= 1 << (address_byte % self.beat_bytes)
            lanes.append(mask)
        if data is None:
            data = [self.tb.random.getrandbits(8 * self.beat_bytes) for _ in range(beats)]
        if strobes is None:
            strobes = lanes
        elif callable(strobes):
            strobes = [strobes(index, mask) & mask for index, mask in enumerate(lanes)]
        return WriteHandle(address, beats, awid, size, burst, list(data), list(strobes))

    def send_aw(self, handle):
        aw = self.aw._transaction_obj()
        aw.awid = handle.awid
        aw.awaddr = handle.address
        aw.awlen = handle.len
        aw.awsize = handle.size
        aw.awburst = handle.burst
        self.outstanding[handle.awid].append(handle)
        self.handles.append(handle)
        self.aw_pending.append(aw)
        self.aw_wake.set()

    def send_w(self, handle):
        for index, (data, strobe) in enumerate(zip(handle.data, handle.strobes)):
            w = self.w._transaction_obj()
            w.wdata = data
            w.wstrb = strobe
            w.wlast = int(index == handle.len)
            self.w_pending.append(w)
        self.w_wake.set()
        handle.w_sent = True

    def write(self, address, beats, awid=0, size=None, burst=BURST_INCR, data=None,
              strobes=None, hold_w=False):
        """Queue one burst; with hold_w its W beats wait for send_w."""
        handle = self.make(address, beats, awid, size, burst, data, strobes)
        self.send_aw(handle)
        if not hold_w:
            self.send_w(handle)
        return handle

    def throttle(self, generator_aw=None, generator_w=None, generator_b=None):
        for channel, generator in ((self.aw, generator_aw), (self.w, generator_w),
                                   (self.b, generator_b)):
            if generator is None:
                # Clearing the generator keeps its last value, which may be a pause
                channel.clear_pause_generator()
                channel.pause = False
            else:
                channel.set_pause_generator(generator)

    def idle(self):
        return not any(self.outstanding.values())

    async def wait(self, limit=200000, stall=20000):
        """Wait until every burst has its B. A burst stuck on AW, W or B fails the test, and so
        does a stretch of `stall` cycles in which no AW, W or B moves."""
        start = self.tb.cycle
        writes = self.tb.model.writes
        progress = None
        moved = start
        while not self.idle():
            await ClockCycles(self.tb.dut.clk, 16)
            now = (writes.aw_count, writes.w_count, writes.b_count)
            if now != progress:
                progress = now
                moved = self.tb.cycle
            if self.tb.cycle - start > limit or self.tb.cycle - moved > stall:
                waiting = [handle for queue in self.outstanding.values() for handle in queue]
                first = waiting[0]
                dut = self.tb.dut
                raise AssertionError(
                    f"{len(waiting)} writes without B after {self.tb.cycle - start} cycles, "
                    f"first ID {first.awid:#x} addr {first.address:#x}; awready "
                    f"{int(dut.s_axi_awready.value)} wready {int(dut.s_axi_wready.value)} "
                    f"bvalid {int(dut.s_axi_bvalid.value)}, AW accepted {writes.aw_count}, "
                    f"W beats {writes.w_count}, B seen {writes.b_count}")


class WriteMonitor:
    """Feeds every AW, W and B handshake of the host slave to the listeners with its cycle."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.listeners = []
        self.enabled = True
        clock.samplers.append(self.step)

    def step(self, cycle):
        if not self.enabled:
            return
        dut = self.dut
        if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
            aw = AwRecord(int(dut.s_axi_awid.value), int(dut.s_axi_awaddr.value),
                          int(dut.s_axi_awlen.value), int(dut.s_axi_awsize.value),
                          int(dut.s_axi_awburst.value), cycle)
            for listener in self.listeners:
                listener.on_aw(aw)
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            beat = (int(dut.s_axi_wdata.value), int(dut.s_axi_wstrb.value),
                    int(dut.s_axi_wlast.value), cycle)
            for listener in self.listeners:
                listener.on_w(*beat)
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            for listener in self.listeners:
                listener.on_b(int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value), cycle)
