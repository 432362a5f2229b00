"""Host read tests: shapes, decode, per-ID order, flush reads and reset."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env.testbench import ECAM_BASE, ecam_address, port_buses
from model.config import Window

from .common import (address_in, hold_reset, new_testbench, settle_and_check, throttle,
                     unthrottle)


@cocotb.test()
async def read_basic(dut):
    tb = await new_testbench(dut)
    tb.devices[0].latency = 40
    largest = tb.build.beat_bytes.bit_length() - 1
    offset = 0
    for size in range(largest + 1):
        for beats in (1, 2, 3, 4, 8, 16, 64, 256):
            if beats << size > 4096:
                continue
            offset = (offset + 4096 + 0x1000) & ~0xFFF
            tb.read(address_in(0, offset), beats, size=size, arid=size)
    await settle_and_check(tb)


@cocotb.test()
async def read_pieces(dut):
    tb = await new_testbench(dut)
    largest = tb.build.beat_bytes.bit_length() - 1
    beat = 1 << largest
    # The piece limit caps the cut at 512 bytes with every tag usable, so the last three
    # phases lower TAG_LIMIT until the cut follows MRRS (64 KiB over 64, 32 and 16 tags)
    for phase, (mrrs, rcb, tag_limit) in enumerate(((128, 64, 0), (256, 128, 0), (512, 64, 0),
                                                    (1024, 128, 0), (1024, 64, 64),
                                                    (2048, 128, 32), (4096, 64, 16))):
        await tb.configure(mrrs=mrrs, rcb=rcb, tag_limit=tag_limit)
        tb.devices[0].split = "random" if phase % 2 else "rcb"
        base = address_in(0, 0x100000 * (phase + 1))
        arid = 0
        # INCR up to a 4 KB boundary, across MRRS cuts, unaligned starts
        for start, beats in ((0xF80, 2), (0x040, 15), (0x013, 1), (0xFC0, 1), (0x000, 4096 // beat),
                             (0x7C0, 9), (0x1234, 5)):
            tb.read(base + start, beats, arid=arid)
            arid += 1
        # Narrow and unaligned beats
        for size in range(largest):
            tb.read(base + 0x2002 + size * 0x40, 7, size=size, arid=arid)
            arid += 1
        # WRAP in one piece and in two
        for start, beats, size in ((0x30C0, 4, largest), (0x3100, 4, largest),
                                   (0x3240, 8, largest), (0x3380, 16, largest), (0x3404, 2, 2),
                                   (0x3508, 4, 3)):
            tb.read(base + start, beats, size=min(size, largest), arid=arid, burst=2)
            arid += 1
        # FIXED of several beats
        tb.read(base + 0x5100, 4, size=3, arid=arid, burst=0)
        tb.read(base + 0x5208, 3, size=largest, arid=arid + 1, burst=0)
        await tb.wait_idle()
    await settle_and_check(tb)


@cocotb.test()
async def read_random(dut):
    tb = await new_testbench(dut, mrrs=256, np_credits=8)
    throttle(tb)
    rng = tb.random
    largest = tb.build.beat_bytes.bit_length() - 1
    for device in tb.devices:
        device.latency = rng.randint(20, 300)
        device.jitter = 100
        device.split = "random"
    for _ in range(400):
        port = rng.randrange(tb.build.ports)
        size = rng.choice([largest] * 4 + list(range(largest)))
        beats = rng.choice([1, 1, 2, 4, 8, 16, 33])
        burst = rng.choice([1, 1, 1, 2, 0])
        if burst == 2:
            # Keep the linear span inside the page, because the AXI master splits at 4 KB
            beats = rng.choice([2, 4, 8, 16])
            start = rng.randrange(0, 0x8000, beats << size)
            start += rng.randrange(beats) << size
            if (start % 4096) + (beats << size) > 4096:
                start = (start & ~0xFFF) + (start % (beats << size))
        else:
            start = rng.randrange(0, 0x10000)
            if (start % 4096) + (beats << size) > 4096:
                start &= ~0xFFF
        tb.read(address_in(port, 0x200000 + start, low=rng.random() < 0.3), beats, size=size,
                arid=rng.randrange(1 << min(tb.build.axi_id_bits, 5)), burst=burst)
        if rng.random() < 0.2:
            await ClockCycles(dut.clk, rng.randint(1, 40))
    await tb.wait_idle()
    unthrottle(tb)
    await settle_and_check(tb)


@cocotb.test()
async def decode(dut):
    tb = await new_testbench(dut)
    ports = tb.build.ports
    beat = tb.build.beat_bytes.bit_length() - 1
    for port in range(ports):
        tb.read(address_in(port, 0x1000), 2, arid=port)
        tb.read(address_in(port, 0x2000, low=True), 2, arid=port)
    # Nowhere and an unclaimed bus
    tb.read(0x10, 3, arid=1)
    tb.read(0xFFFF_0000_0000_0000, 1, arid=2)
    tb.read(ecam_address(0xF0, 0, 0, 0), 1, size=2, arid=3)
    # ECAM reads the local responder refuses
    secondary = port_buses(0)[0]
    tb.read(ecam_address(secondary, 0, 0, 0), 2, size=2, arid=4)
    tb.read(ecam_address(secondary, 0, 0, 0), 1, size=3, arid=5)
    tb.read(ecam_address(secondary, 0, 0, 0), 1, size=2, arid=6, flush=True)
    await tb.wait_idle()

    # Overlapping windows: the lower port wins, and ECAM wins over every window
    if ports > 1:
        regs = tb.model.registers
        low, high = tb.model.ports[0].windows[0].base, tb.model.ports[0].windows[0].limit
        for address, value in regs.window_setup(1, 0, Window(True, low, high)):
            await tb.write_register(address, value)
        tb.read(low + 0x4000, 2, arid=7)
    regs = tb.model.registers
    ecam_window = Window(True, ECAM_BASE, ECAM_BASE + (1 << 28) - 1)
    for address, value in regs.window_setup(0, 1, ecam_window):
        await tb.write_register(address, value)
    tb.read(ecam_address(secondary, 0, 0, 0x10), 1, size=2, arid=8)
    await settle_and_check(tb)


@cocotb.test()
async def same_id_ports(dut):
    tb = await new_testbench(dut)
    ports = tb.build.ports
    tb.devices[0].latency = 600
    if ports > 1:
        tb.devices[1].latency = 20
    throttle(tb, r_stall=0.2, tx_ready=1.0)
    other = 1 if ports > 1 else 0
    for round_index in range(6):
        tb.read(address_in(0, 0x1000 * round_index), 4, arid=5)
        tb.read(address_in(other, 0x1000 * round_index), 4, arid=5)
        tb.read(0x20, 2, arid=5)
        tb.read(address_in(other, 0x8000 + 0x100 * round_index), 2, arid=6)
    await tb.wait_idle()
    unthrottle(tb)
    await settle_and_check(tb)


@cocotb.test()
async def flush_read(dut):
    tb = await new_testbench(dut)
    largest = tb.build.beat_bytes.bit_length() - 1
    for port in range(tb.build.ports):
        for offset in (0x0, 0x4, 0x13, 0x7F, 0xFFC, 0x1_0040):
            tb.read(address_in(port, offset), 1, size=largest, arid=port, flush=True)
            tb.read(address_in(port, offset, low=True), 1, size=2, arid=port + 8, flush=True)
        tb.read(address_in(port, 0x500), 4, arid=port)
    await settle_and_check(tb)


@cocotb.test()
async def reset_traffic(dut):
    tb = await new_testbench(dut)
    throttle(tb, r_stall=0.3, tx_ready=0.8)
    for index in range(120):
        tb.read(address_in(index % tb.build.ports, 0x800 * index), 4, arid=index % 16)
    await ClockCycles(dut.clk, 400)

    # Reset under traffic: outstanding reads are dropped without responses
    await hold_reset(tb)
    problems = []

    # Offer an AR, an APB access and a completion in the first cycle after reset. The link
    # stays up through reset, and InitFC follows once reset has ended, because the block
    # ignores credit updates while it is in reset.
    for link in tb.links:
        link.link_up = True
    stale = tb.devices[0].complete(_fake_request(tb), None)[0]
    tb.links[0].send(stale)
    await FallingEdge(dut.clk)
    tb.scoreboard.enabled = True
    dut.rst_n.value = 1
    tb.apb.grace_until = tb.cycle + 4
    for port, link in enumerate(tb.links):
        link.bring_up()
        tb.model.registers.link_up[port] = True
    tb.read(address_in(0, 0x40), 2, arid=1)
    apb = cocotb.start_soon(tb.apb.read(tb.model.registers.id_register()))
    for cycle in range(2):
        await RisingEdge(dut.clk)
        if cycle == 0:
            for name in ("s_axi_arready", "s_axi_rvalid", "s_axi_awready", "s_axi_wready",
                         "s_axi_bvalid", "apb_pready", "irq_valid", "m_axi_arvalid",
                         "m_axi_awvalid", "m_axi_wvalid"):
                if int(getattr(dut, name).value):
                    problems.append(f"{name} high in the first cycle after reset")
            for port in range(tb.build.ports):
                for name in ("rx_ready", "tx_valid"):
                    if int(getattr(dut, f"p{port}_{name}").value):
                        problems.append(f"p{port}_{name} high in the first cycle after reset")
    value, error = await apb
    expected = tb.model.registers.read_value(tb.model.registers.id_register())
    if error or (expected is not None and value != expected):
        problems.append(f"APB read in the first cycle after reset: {value:#x} error {error}")
    for line in problems:
        tb.model.error(line)
    await tb.wait_idle()
    await tb.configure()
    tb.read(address_in(1 % tb.build.ports, 0x80), 8, arid=2)
    await settle_and_check(tb)


def _fake_request(tb):
    from cocotbext.pcie.core.tlp import Tlp, TlpType
    from cocotbext.pcie.core.utils import PcieId
    request = Tlp()
    request.fmt_type = TlpType.MEM_READ_64
    request.requester_id = PcieId.from_int(tb.model.ports[0].requester_id)
    request.tag = 3
    request.set_addr_be(address_in(0, 0x40), 64)
    return request


@cocotb.test()
async def held_read_same_bytes(dut):
    """ID 8 has a read open at port 0 when it reads from port 1, so that read is held. ID 7 then
    reads the same bytes and one more beat from port 1. Its MRds leave first, and the held
    read's identical MRd leaves only after the port 0 read has returned RLAST."""
    tb = await new_testbench(dut)
    if tb.build.ports < 2:
        return
    tb.devices[0].latency = 600
    tb.devices[1].latency = 40
    tb.read(address_in(0, 0x0), 1, arid=8)
    await ClockCycles(dut.clk, 20)
    tb.read(address_in(1, 0x33C0), 1, arid=8)
    await ClockCycles(dut.clk, 20)
    tb.read(address_in(1, 0x33C0), 2, arid=7)
    await settle_and_check(tb)

    pieces = tb.model.pieces
    blocking = next(piece for piece in pieces if piece.ar.id == 8 and piece.port == 0)
    held = next(piece for piece in pieces if piece.ar.id == 8 and piece.port == 1)
    passing = [piece for piece in pieces if piece.ar.id == 7]
    sent = [tlp.address for _, tlp in tb.devices[1].requests]
    base = address_in(1, 0)
    assert sent == [base + 0x33C0, base + 0x3400, base + 0x33C0], (
        f"MRds on port 1 at {[hex(address - base) for address in sent]}")
    assert all(piece.tx_cycle < blocking.answered_cycle for piece in passing), (
        "ID 7 waited for the held read of ID 8")
    assert held.tx_cycle > blocking.answered_cycle, "the held read left before its hold ended"


@cocotb.test()
async def hol_blocked_port(dut):
    """One port never answers; reads of other IDs to other ports must still complete."""
    tb = await new_testbench(dut, timeout_ticks=16000)
    if tb.build.ports < 2:
        return
    tb.devices[0].fault_plan = lambda request, serial: {"kind": "drop"}
    tb.read(address_in(0, 0x0), 2, arid=1)
    tb.read(address_in(1, 0x0), 2, arid=1)
    await ClockCycles(dut.clk, 50)
    events = [tb.read(address_in(1, 0x1000 + 0x100 * index), 2, arid=2) for index in range(4)]
    await ClockCycles(dut.clk, 3000)
    answered = sum(1 for event in events if event.is_set())
    assert answered == len(events), (f"{answered} of {len(events)} reads of ID 2 to port 1 "
                                     f"answered while ID 1 waits on port 0")


async def _held_read_behind_queued_reads(dut, after_rlast):
    """Port 1 sends nothing while 20 reads of ID 3 wait in its non-posted queue and read
    list. ID 1 has a read open at port 0 when it reads from port 1, so that read is held. ID 2
    then reads from port 1, before or after the RLAST that ends the hold. Per the read queue's
    order the read that joins port 1's list first sends its MRd first."""
    tb = await new_testbench(dut)
    if tb.build.ports < 2:
        return tb
    tb.devices[0].latency = 300
    link = tb.links[1]
    link.tx_ready_prob = 0.0
    base = address_in(1, 0)
    blocking = tb.read(address_in(0, 0x0), 1, arid=1)
    await ClockCycles(dut.clk, 10)
    for index in range(20):
        tb.read(base + 0x1000 + 0x40 * index, 1, arid=3)
    await ClockCycles(dut.clk, 10)
    tb.read(base + 0x4000, 1, arid=1)
    if after_rlast:
        await blocking.wait()
        await ClockCycles(dut.clk, 100)
    else:
        await ClockCycles(dut.clk, 10)
    tb.read(base + 0x5000, 1, arid=2)
    await ClockCycles(dut.clk, 20)
    await blocking.wait()
    await ClockCycles(dut.clk, 100)
    link.tx_ready_prob = 1.0
    await settle_and_check(tb)
    sent = [tlp.address - base for _, tlp in tb.devices[1].requests]
    held, passing = sent.index(0x4000), sent.index(0x5000)
    tb.log.info(f"port 1 MRd order: held read {held}, other ID {passing} of {len(sent)}")
    first = "held" if held < passing else "other"
    expected = "held" if after_rlast else "other"
    assert first == expected, (f"the {first} read's MRd left first, the {expected} read's "
                               f"was expected first")
    return tb


@cocotb.test()
async def held_read_behind_queued_reads(dut):
    await _held_read_behind_queued_reads(dut, after_rlast=False)


@cocotb.test()
async def held_read_released_before_queued_read(dut):
    await _held_read_behind_queued_reads(dut, after_rlast=True)


async def _held_read_near_full_queue(dut, held_reads):
    """ID 2 has a read open at port 2 when it reads from port 1, and further reads of ID 1 wait
    for ID 1's read at port 0, so held_reads reads are held in the read queue. ID 3 then reads
    from port 1 before ID 2's hold ends. Returns the ID 2 and ID 3 pieces."""
    tb = await new_testbench(dut)
    if tb.build.ports < 3:
        return None, None
    tb.devices[0].latency = 2000
    tb.devices[2].latency = 300
    base = address_in(1, 0)
    tb.read(address_in(0, 0x0), 1, arid=1)
    tb.read(address_in(2, 0x0), 1, arid=2)
    await ClockCycles(dut.clk, 20)
    tb.read(base + 0x4000, 1, arid=2)
    for index in range(held_reads - 1):
        tb.read(base + 0x8000 + 0x40 * index, 1, arid=1)
    tb.read(base + 0x5000, 1, arid=3)
    await settle_and_check(tb)

    pieces = {piece.address - base: piece for piece in tb.model.pieces if piece.port == 1}
    held, other = pieces[0x4000], pieces[0x5000]
    tb.log.info(f"ID 3 AR in cycle {other.ar.cycle}, MRd in {other.tx_cycle}; ID 2 hold ended "
                f"in cycle {held.ar.hold_end}, MRd in {held.tx_cycle}")
    return held, other


@cocotb.test()
async def held_read_with_full_read_queue(dut):
    """32 held reads fill the read queue, so AR stalls the ID 3 read until the released ID 2
    read has left the queue, and the ID 2 MRd leaves first."""
    held, other = await _held_read_near_full_queue(dut, 32)
    if held is None:
        return
    assert other.ar.cycle > held.ar.hold_end, (
        f"AR accepted the ID 3 read in cycle {other.ar.cycle} while 32 reads waited, before "
        f"the hold ended in cycle {held.ar.hold_end}")
    assert held.tx_cycle < other.tx_cycle, (
        f"the ID 3 read's MRd (cycle {other.tx_cycle}) left ahead of the released read's "
        f"(cycle {held.tx_cycle}), although it was accepted after the release")


@cocotb.test()
async def held_read_with_31_waiting(dut):
    """With 31 held reads the ID 3 read takes the last entry, before ID 2's hold ends, and its
    MRd must leave ahead of the released read's."""
    held, other = await _held_read_near_full_queue(dut, 31)
    if held is None:
        return
    assert other.ar.cycle < held.ar.hold_end, "the ID 3 read was accepted after the hold ended"
    assert other.tx_cycle < held.tx_cycle, (
        f"the held read's MRd (cycle {held.tx_cycle}) left ahead of the ID 3 read's (cycle "
        f"{other.tx_cycle}), which was accepted in cycle {other.ar.cycle}, before the hold "
        f"ended in cycle {held.ar.hold_end}")
