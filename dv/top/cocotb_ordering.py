"""Outbound ordering: posted writes mixed with reads, posted never blocked, fairness, reset."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from env.device import ErrorInjector
from env.link import FC_COMPLETION, FC_NONPOSTED, FC_POSTED
from env.testbench import Testbench, ecam_address, port_buses
from model.frontend import BURST_INCR, BURST_WRAP
from model.inbound import split_problems
from model.ordering import ATTR_IDO, ATTR_RO

from .cocotb_inbound import CompletionCatcher
from .common import address_in, hold_reset, new_testbench, throttle, unthrottle
from .contain_common import wait_for
from .write_helpers import (posted_pending, random_strobes, set_mps, settle_writes_and_check,
                            throttle_writes, unthrottle_writes, wait_b, writes_done)

# A read may wait for every write whose last W beat came before its AR, and for one more 4 KB
# write whose number was taken while the read was in the pipeline. With the link ready 70% of
# cycles that is about 92 cycles, plus one MPS TLP and the pipeline.
READ_WAIT_LIMIT = 200

# Host memory behind the DMA master, for device reads
DMA_IMAGE = bytes((index * 7 ^ index >> 8) & 0xFF for index in range(1 << 16))


@cocotb.test()
async def posted_mixed_reads(dut):
    tb = Testbench(dut)
    # Few posted credits, so MWr TLPs also wait for UpdateFC
    for link in tb.links:
        link.grant[FC_POSTED] = (8, 96)
    await tb.start(mrrs=256, np_credits=8)
    throttle(tb, r_stall=0.3, tx_ready=0.7)
    throttle_writes(tb, w_stall=0.3, b_stall=0.4)
    rng = tb.random
    largest = tb.build.beat_bytes.bit_length() - 1
    await set_mps(tb, 256)
    for device in tb.devices:
        device.latency = rng.randint(20, 200)
        device.jitter = 60
        device.split = "random"
    ids = 1 << min(tb.build.axi_id_bits, 4)
    for _ in range(300):
        port = rng.randrange(tb.build.ports)
        # Bursts stay inside their 4 KB page, as AXI requires
        offset = (rng.randrange(8) << 12) | (rng.randrange(0x800) & ~0x3F)
        low = rng.random() < 0.3
        choice = rng.random()
        if choice < 0.45:
            beats = rng.choice([1, 2, 4, 8, 16])
            size = rng.choice([largest, largest, 2])
            strobes = random_strobes(rng, rng.choice([0.3, 0.9])) if rng.random() < 0.3 else None
            tb.writer.write(address_in(port, offset, low), beats, awid=rng.randrange(ids),
                            size=size, strobes=strobes)
        elif choice < 0.5:
            tb.writer.write(ecam_address(port_buses(port)[0], 0, 0, 4 * rng.randrange(64)), 1,
                            awid=rng.randrange(ids), size=2)
        else:
            tb.read(address_in(port, offset, low), rng.choice([1, 2, 4, 8]),
                    arid=rng.randrange(ids))
        if rng.random() < 0.2:
            await ClockCycles(dut.clk, rng.randint(1, 30))
    await writes_done(tb)
    await tb.wait_idle()
    unthrottle(tb)
    unthrottle_writes(tb)
    orders = [port.order for port in tb.model.port_models]
    tb.log.info(f"ordering checked on {tb.model.ordering.checked} TLPs, "
                f"{tb.model.shared_headers} MRds matched reads of two IDs, "
                f"{sum(order.ambiguous for order in orders)} of them in a free order, "
                f"{sum(order.traded for order in orders)} pairings swapped")
    await settle_writes_and_check(tb)


@cocotb.test()
async def posted_not_blocked(dut):
    """With no non-posted credits left, reads stall in the port while writes still leave."""
    tb = await new_testbench(dut, np_credits=4)
    device = tb.devices[0]
    device.return_np_credits = False
    reads = [tb.read(address_in(0, 0x100 * index), 2, arid=index % 4) for index in range(12)]
    await ClockCycles(dut.clk, 200)
    handles = [tb.writer.write(address_in(0, 0x10000 + 0x1000 * index), 8, awid=index % 4)
               for index in range(24)]
    await writes_done(tb, limit=20000)
    sent = len(device.posted)
    answered = sum(1 for event in reads if event.is_set())
    tb.log.info(f"{sent} MWr TLPs left while {12 - answered} reads waited for credits")
    if posted_pending(tb) or sent == 0 or any(handle.resp is None for handle in handles):
        tb.model.error("posted writes did not all leave while reads waited for NP credits")
    if answered > 4:
        tb.model.error(f"{answered} reads answered with 4 NP credits granted")
    device.return_np_credits = True
    tb.links[0].return_credits(FC_NONPOSTED, 32, 0)
    await tb.wait_idle()
    await settle_writes_and_check(tb)


@cocotb.test()
async def completion_credits_ro(dut):
    """Device reads answered while the link partner holds back completion credits: the
    completions wait and a host write still leaves. Then a host write waits for posted
    credits, a completion with RO passes it, and completions without RO, or with IDO from the
    host writes' own ID, stay behind it."""
    tb = Testbench(dut)
    port = 0
    link = tb.links[port]
    link.grant[FC_COMPLETION] = (1, 0)
    link.grant[FC_POSTED] = (2, 64)
    await tb.start(timeout_ticks=40, tick_prescaler=0)
    tb.model.containment.accept_completions = True
    tb.memory.write(0, DMA_IMAGE)
    device = tb.devices[port]
    catcher = CompletionCatcher(port)
    link.listeners.append(catcher)
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    requester = device.bus << 8

    def device_read(address, tag, attr=0):
        read = Tlp()
        read.fmt_type = TlpType.MEM_READ
        read.requester_id = PcieId.from_int(requester)
        read.tag = tag
        read.attr = attr
        read.set_addr_be(address, 256)
        injector._send_tlp("dma", read, f"MRd tag {tag} attr {attr}")
        return read

    def sent(tags):
        return sum(len(catcher.by_tag.get(tag, [])) for tag in tags)

    # One completion header granted: the first completion leaves and the rest wait
    reads = [device_read(0x1000 * tag, tag) for tag in range(4)]
    await ClockCycles(dut.clk, 1500)
    if sent(range(4)) != 1:
        tb.model.error(f"{sent(range(4))} completions left with one completion credit granted")
    write = tb.writer.write(address_in(port, 0x100), 1, awid=1)
    await wait_for(tb, lambda: len(device.posted) >= 1, 2000,
                   "host write while completions wait for credits")
    if sent(range(4)) != 1:
        tb.model.error("completions left before the partner returned completion credits")
    link.return_credits(FC_COMPLETION, 100, 0)
    await wait_for(tb, lambda: sent(range(4)) == 8, 4000, "completions after UpdateFC")
    await wait_b(tb, write)

    # The partner keeps its posted credits: two writes use the two headers and the third waits
    device.return_posted_credits = False
    writes = [tb.writer.write(address_in(port, 0x1000 * (index + 1)), 1, awid=2)
              for index in range(3)]
    for handle in writes:
        await wait_b(tb, handle)
    await ClockCycles(dut.clk, 400)
    if len(device.posted) != 3:
        tb.model.error(f"{len(device.posted)} MWr sent, the third host write should wait for "
                       f"posted credits")
    posted_before = len(device.posted)

    # RO passes the waiting write. Without RO, or with IDO and the writes' own requester ID
    # as Completer ID, the completions wait for it.
    reads.append(device_read(0x8000, 10, ATTR_RO))
    await wait_for(tb, lambda: sent([10]) == 2, 4000, "RO completions past the waiting write")
    reads.append(device_read(0x9000, 11))
    reads.append(device_read(0xA000, 12, ATTR_IDO))
    await ClockCycles(dut.clk, 1500)
    if sent([11, 12]) or len(device.posted) != posted_before:
        tb.model.error(f"{sent([11, 12])} completions without RO left while a posted write "
                       f"waited for credits")
    device.return_posted_credits = True
    link.return_credits(FC_POSTED, 8, 256)
    await wait_for(tb, lambda: sent([11, 12]) == 4, 4000, "completions after the write")
    mwr_cycle = device.posted[posted_before][0]
    for tag in (11, 12):
        if catcher.cycles[tag][0] <= mwr_cycle:
            tb.model.error(f"completion of tag {tag} at cycle {catcher.cycles[tag][0]}, before "
                           f"the posted write it must follow at {mwr_cycle}")
    for read in reads:
        for problem in split_problems(read, catcher.by_tag.get(read.tag, []), 64, 128,
                                      lambda byte: DMA_IMAGE[byte]):
            tb.model.error(problem)
    await tb.wait_idle()
    await settle_writes_and_check(tb)


@cocotb.test()
async def posted_stream_fairness(dut):
    """A steady stream of 4 KB writes to one port while reads of other IDs are issued: each read
    leaves soon after the writes it must follow, not after the stream ends."""
    tb = await new_testbench(dut)
    await set_mps(tb, 512, ports=[0])
    beat = tb.build.beat_bytes
    tb.devices[0].latency = 60
    tb.links[0].tx_ready_prob = 0.7
    bursts = 120
    for index in range(bursts):
        tb.writer.write(address_in(0, 0x100000 + 4096 * index), 4096 // beat, awid=index % 8)
    reads = []
    await ClockCycles(dut.clk, 300)
    for index in range(24):
        reads.append(tb.read(address_in(0, 0x40 * index), 1, arid=8 + index % 8))
        await ClockCycles(dut.clk, 150)
    await writes_done(tb)
    await tb.wait_idle()
    tb.links[0].tx_ready_prob = 1.0
    pieces = [piece for piece in tb.model.pieces if piece.port == 0 and piece.kind == "mem"]
    writes = [burst for burst in tb.model.writes.bursts if burst.port == 0]
    worst = 0
    during = 0
    for piece in pieces:
        barrier = max([burst.done_cycle for burst in writes
                       if 0 <= burst.last_w_cycle < piece.ar.cycle] + [piece.ar.cycle])
        wait = piece.tx_cycle - barrier
        worst = max(worst, wait)
        if any(burst.done_cycle > piece.tx_cycle for burst in writes):
            during += 1
    last_write = max(burst.done_cycle for burst in writes)
    tb.log.info(f"{len(pieces)} reads, {during} left while writes were still being sent, worst "
                f"wait {worst} cycles after their barrier, stream ended at {last_write}")
    if worst > READ_WAIT_LIMIT:
        tb.model.error(f"a read waited {worst} cycles after the writes before it had left, "
                       f"more than {READ_WAIT_LIMIT}")
    if during < len(pieces) // 2:
        tb.model.error(f"only {during} of {len(pieces)} reads left while the write stream ran")
    await settle_writes_and_check(tb)


@cocotb.test()
async def reset_write_traffic(dut):
    tb = await new_testbench(dut)
    throttle(tb, r_stall=0.3, tx_ready=0.6)
    throttle_writes(tb, w_stall=0.2, b_stall=0.3)
    ports = tb.build.ports
    for index in range(80):
        tb.writer.write(address_in(index % ports, 0x1000 * index), 8, awid=index % 16)
        if index % 4 == 0:
            tb.read(address_in(index % ports, 0x1000 * index + 0x800), 4, arid=index % 16)
        if index % 10 == 0:
            tb.writer.write(ecam_address(port_buses(index % ports)[0], 0, 0, 0x10), 1,
                            awid=index % 16, size=2)
    await ClockCycles(dut.clk, 300)

    # Reset in mid-burst: everything in flight is dropped without responses
    tb.write_monitor.enabled = False
    await hold_reset(tb)
    unthrottle_writes(tb)
    tb.writer.reset_state()
    problems = []

    # AW, W, an AR and an APB access are offered in the first cycle after reset
    for link in tb.links:
        link.link_up = True
    await FallingEdge(dut.clk)
    tb.scoreboard.enabled = True
    tb.write_monitor.enabled = True
    dut.rst_n.value = 1
    tb.apb.grace_until = tb.cycle + 4
    first = tb.writer.write(address_in(0, 0x40), 2, awid=1)
    tb.read(address_in(0, 0x40), 2, arid=1)
    apb = cocotb.start_soon(tb.apb.read(tb.model.registers.id_register()))
    await RisingEdge(dut.clk)
    for name in ("s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready",
                 "s_axi_rvalid", "apb_pready"):
        if int(getattr(dut, name).value):
            problems.append(f"{name} high in the first cycle after reset")
    for port in range(ports):
        if int(getattr(dut, f"p{port}_tx_valid").value):
            problems.append(f"p{port}_tx_valid high in the first cycle after reset")
    await apb

    # InitFC only once the block is out of reset, because it ignores credit updates before
    for port, link in enumerate(tb.links):
        link.bring_up()
        tb.model.registers.link_up[port] = True
    for line in problems:
        tb.model.error(line)
    await writes_done(tb, limit=20000)
    if first.resp is None:
        tb.model.error("write offered in the first cycle after reset got no B")
    await tb.wait_idle()

    # The windows are back at reset values, so set them up again and write once more
    await tb.configure()
    tb.writer.write(address_in(1 % ports, 0x80), 4, awid=2, burst=BURST_WRAP, size=4)
    tb.writer.write(address_in(1 % ports, 0x1000), 4, awid=2, burst=BURST_INCR)
    await settle_writes_and_check(tb)
