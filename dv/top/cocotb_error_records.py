"""Error kinds of the port error block: status, mask, severity, count, header log and records."""

import cocotb
from cocotb.triggers import ClockCycles

from env.device import MSG_ERR_COR, MSG_ERR_FATAL, MSG_ERR_NONFATAL, ErrorInjector
from env.events import link_down, link_up
from env.link import FC_NONPOSTED, FC_POSTED
from env.memory import FaultyMemory
from model.errors import (CONTAIN_CTRL, CONTAIN_FATAL_MSG, CONTAIN_NONFATAL_MSG, CREDIT_STALL,
                          ERR_MASK, ERR_SEVERITY0, ERR_SEVERITY1, KIND, KIND_MASK,
                          SEVERITY_FATAL, error_count_register, error_register, severity_reset)
from model.registers import COUNTERS, counter_register

from .common import address_in, containment_testbench, settle_and_check
from .contain_common import (check_error_block, check_records, clear_errors,
                             credit_stall_trigger, enable_records, hold, request_release, resume,
                             wait_contained, wait_events, wait_for, wait_released)

TICKS = 12

# Posted header credits the port advertises, and a short credit-stall limit
POSTED_HEADERS = 64
STALL_CYCLES = 1500


async def _idle(tb):
    await tb.wait_idle(limit=40 * TICKS * tb.model.ports[0].tick_period(tb.build))


async def _checked(tb, port):
    await ClockCycles(tb.dut.clk, 32)
    await check_error_block(tb, [port])
    for name in COUNTERS:
        await tb.read_register(counter_register(port, name))
    await clear_errors(tb, port)
    await check_error_block(tb, [port])


async def _finish(tb):
    await tb.wait_idle(limit=100000)
    await check_error_block(tb)
    check_records(tb)
    await settle_and_check(tb)


def _one_fault(device, kind, **options):
    def plan(request, serial, first=len(device.requests)):
        return dict(kind=kind, **options) if serial == first else None
    device.fault_plan = plan


@cocotb.test()
async def error_kinds(dut):
    """Each non-fatal kind injected on its own with records enabled: status bit, count,
    first-error header and an IRQ_EVENT record."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 0
    device = tb.devices[port]
    device.latency = 80
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    await enable_records(tb, port)
    await check_error_block(tb, [port])

    # Completion kinds from the device model's faults
    for fault, options in (("poison", {"index": 1}), ("ur", {}), ("ca", {}), ("crs", {}),
                           ("bc_off", {"index": 0}), ("la_off", {"index": 1}),
                           ("long", {"index": 3}), ("mid_rcb", {}), ("drop", {}),
                           ("tc_extra", {})):
        _one_fault(device, fault, **options)
        event = tb.read(address_in(port, 0x4000 + 0x40 * len(device.requests)), 4, arid=1)
        await wait_events(tb, [event])
        await _idle(tb)
        tb.log.info(f"fault {fault}: error counts "
                    f"{[count for count in tb.model.containment.blocks[port].counts]}")
        await _checked(tb, port)
    device.fault_plan = None

    # Unexpected completions: one for a free tag, and one whose T9 and T8 name a tag the build
    # does not have while the tag of its low eight bits waits for its own completions
    injector.stray_completion()
    await ClockCycles(dut.clk, 64)
    await _checked(tb, port)
    device.latency = 600
    sent = len(device.requests)
    event = tb.read(address_in(port, 0x6000), 4, arid=1)
    await wait_for(tb, lambda: len(device.requests) > sent, 2000, "MRd of the waiting read")
    tag = device.requests[sent][1].tag
    injector.stray_completion(tag=tag | 0x300)
    await wait_events(tb, [event])
    await _idle(tb)
    await _checked(tb, port)
    await _finish(tb)


@cocotb.test()
async def error_kinds_inbound(dut):
    """The kinds that the inbound path reports: unsupported and poisoned requests, and the
    correctable and non-fatal messages with their forwarded records."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 0
    device = tb.devices[port]
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    await enable_records(tb, port)
    injector.io_read(requester_id=device.bus << 8, tag=9)
    await ClockCycles(dut.clk, 64)
    await _checked(tb, port)
    injector.memory_write(0x1000, bytes(range(64)), poisoned=True,
                          requester_id=device.bus << 8)
    await ClockCycles(dut.clk, 64)
    await _checked(tb, port)
    for code in (MSG_ERR_COR, MSG_ERR_NONFATAL):
        injector.message(code, requester_id=device.bus << 8)
        await ClockCycles(dut.clk, 64)
        await _checked(tb, port)
    await _finish(tb)


async def _fatal_kinds(dut, causes):
    """Each cause on a port of its own starts containment, with its record, and each port is
    released again."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0, np_credits=1)
    ports = [port for port in causes if port < tb.build.ports]
    for port in ports:
        await enable_records(tb, port)
        tb.devices[port].latency = 100
    for port in ports:
        tb.read(address_in(port, 0x100), 2, arid=port)
    await ClockCycles(dut.clk, 400)
    for port in ports:
        injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        block = tb.model.containment.blocks[port]
        cause = causes[port]
        if cause == "malformed":
            await tb.write_register(error_register(port, ERR_SEVERITY0),
                                    block.severity[0] & ~3 | 2)
            injector.malformed_type()
        elif cause == "unexpected":
            await tb.write_register(error_register(port, ERR_SEVERITY0),
                                    block.severity[0] & ~(3 << 2) | (2 << 2))
            injector.stray_completion()
        elif cause == "message":
            injector.message(MSG_ERR_FATAL, requester_id=tb.devices[port].bus << 8)
        elif cause == "link_down":
            link_down(tb, port)
        elif cause == "credit_stall":
            tb.devices[port].return_np_credits = False
            await tb.write_register(error_register(port, 0x38), 1500)
            for index in range(4):
                tb.read(address_in(port, 0x1000 * index), 1, arid=port)
            await credit_stall_trigger(tb, port, 1500)
    for port in ports:
        await wait_contained(tb, port)
        await check_error_block(tb, [port])
    for port in ports:
        tb.devices[port].return_np_credits = True
        await request_release(tb, port)
    for port in ports:
        await wait_released(tb, port)
    events = [tb.read(address_in(port, 0x2000), 2, arid=port) for port in ports]
    await wait_events(tb, events)
    await _finish(tb)


@cocotb.test()
async def error_fatal_kinds(dut):
    """A malformed TLP and an unexpected completion made fatal, and link down at its reset
    severity."""
    await _fatal_kinds(dut, {0: "malformed", 1: "unexpected", 2: "link_down"})


@cocotb.test()
async def error_fatal_message_stall(dut):
    """ERR_FATAL with FATAL_MSG at reset, and a credit stall."""
    await _fatal_kinds(dut, {1: "message", 3: "credit_stall"})


@cocotb.test()
async def error_mask_severity(dut):
    """A masked kind is only counted. Severity decides containment, and the message enables
    decide it for ERR_FATAL and ERR_NONFATAL."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 1
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    requester = tb.devices[port].bus << 8
    await enable_records(tb, port)

    # Masked: counted, no status, no log, no record, and a masked fatal kind does not contain
    block = tb.model.containment.blocks[port]
    await tb.write_register(error_register(port, ERR_SEVERITY0), block.severity[0] & ~3 | 2)
    await tb.write_register(error_register(port, ERR_MASK),
                            (1 << KIND["UNEXPECTED_CPL"].code) | (1 << KIND["MALFORMED_TLP"].code))
    injector.stray_completion()
    injector.malformed_type()
    await ClockCycles(dut.clk, 100)
    await _checked(tb, port)
    await tb.write_register(error_register(port, ERR_MASK), 0)

    # MALFORMED_TLP back at its reset severity, non-fatal: logged, no containment
    await tb.write_register(error_register(port, ERR_SEVERITY0), severity_reset(0))
    injector.malformed_length()
    await ClockCycles(dut.clk, 100)
    await _checked(tb, port)

    # ERR_FATAL with FATAL_MSG clear does not contain, ERR_NONFATAL with NONFATAL_MSG does
    await tb.write_register(error_register(port, CONTAIN_CTRL), 0)
    injector.message(MSG_ERR_FATAL, requester_id=requester)
    await ClockCycles(dut.clk, 100)
    await _checked(tb, port)
    await tb.write_register(error_register(port, CONTAIN_CTRL), CONTAIN_NONFATAL_MSG)
    injector.message(MSG_ERR_NONFATAL, requester_id=requester)
    await wait_contained(tb, port)
    await _checked(tb, port)
    await tb.write_register(error_register(port, CONTAIN_CTRL), CONTAIN_FATAL_MSG)
    await request_release(tb, port)
    await wait_released(tb, port)

    # ERR_SEVERITY1 reads back its two bits, and ERR_COR made fatal still only logs
    await tb.write_register(error_register(port, ERR_SEVERITY1), 0xFFFF_FFFF)
    await tb.write_register(error_register(port, ERR_SEVERITY0), 0xFFFF_FFFF)
    await tb.read_register(error_register(port, ERR_SEVERITY0))
    injector.message(MSG_ERR_COR, requester_id=requester)
    await ClockCycles(dut.clk, 100)
    await _checked(tb, port)
    await tb.write_register(error_register(port, ERR_SEVERITY0), severity_reset(0))

    await _every_kind_masked(tb, port)
    await _finish(tb)


async def _every_kind_masked(tb, port):
    """Every kind masked at fatal severity, with both message enables and every record enabled.
    Each occurrence is counted and does nothing else: no status bit, no log, no IRQ_EVENT
    record and no containment. Error messages are still forwarded as records."""
    dut = tb.dut
    device = tb.devices[port]
    link = tb.links[port]
    injector = ErrorInjector(link, tb.model.ports[port].requester_id)
    requester = device.bus << 8
    tb.model.containment.accept_completions = True
    await tb.write_register(error_register(port, ERR_MASK), KIND_MASK)
    await tb.write_register(error_register(port, ERR_SEVERITY0), 0xAAAA_AAAA)
    await tb.write_register(error_register(port, ERR_SEVERITY1), SEVERITY_FATAL)
    await tb.write_register(error_register(port, CONTAIN_CTRL),
                            CONTAIN_FATAL_MSG | CONTAIN_NONFATAL_MSG)

    # Kinds of the receive parser and the inbound engine
    injector.malformed_type()
    injector.stray_completion()
    injector.memory_write(0x7000, bytes(range(64)), poisoned=True, requester_id=requester)
    injector.io_read(requester_id=requester, tag=11)
    for code in (MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL):
        injector.message(code, requester_id=requester)
    await ClockCycles(dut.clk, 200)
    await _checked(tb, port)

    # Kinds of the reassembly engine
    device.latency = 80
    for fault, options in (("poison", {"index": 1}), ("ur", {}), ("ca", {}), ("crs", {}),
                           ("bc_off", {"index": 0}), ("drop", {})):
        _one_fault(device, fault, **options)
        event = tb.read(address_in(port, 0x9000 + 0x40 * len(device.requests)), 4, arid=5)
        await wait_events(tb, [event])
        await _idle(tb)
    device.fault_plan = None
    await _checked(tb, port)

    # SLVERR on the B of a device write
    memory = FaultyMemory(tb.memory, lambda address: 0xF0000 <= address < 0xF0040)
    injector.memory_write(0xF0000, bytes(64), requester_id=requester)
    await wait_for(tb, lambda: memory.write_errors, 2000, "SLVERR on the device write")
    await ClockCycles(dut.clk, 100)
    tb.model.containment.occur(port, "DMA_AXI_ERROR", tb.cycle)
    await _checked(tb, port)

    # Posted writes past the 64 advertised headers while host memory takes no AW
    aw = tb.memory.write_if.aw_channel
    hold(aw)
    released = link.released[FC_POSTED][0]
    overflowed = False
    for index in range(2 * POSTED_HEADERS):
        if not await wait_for(tb, lambda: not link.rx_beats and link.rx_current is None, 2000,
                              f"device write {index - 1} taken"):
            break
        sent = injector.memory_write(0xE0000 + 0x40 * index, bytes(64), requester_id=requester)
        if index - (link.released[FC_POSTED][0] - released) >= POSTED_HEADERS:
            sent.kind = "overflow"
            overflowed = True
            break
    if not overflowed:
        tb.model.error("the port released posted credits with AW held, no overflow reached")
    await ClockCycles(dut.clk, 200)
    resume(aw)
    await wait_for(tb, lambda: link.released[FC_POSTED][0] - released == index + 1, 20000,
                   "posted credits of every device write released")
    await _checked(tb, port)

    # Link down while running, then up again with one non-posted header credit
    link_down(tb, port)
    await ClockCycles(dut.clk, 100)
    link.grant[FC_NONPOSTED] = (1, 0)
    link_up(tb, port)
    await ClockCycles(dut.clk, 100)
    await _checked(tb, port)

    # A non-posted head waits past CREDIT_STALL. The first read takes the one credit and the
    # second becomes the head, so the stall is counted once before the credits come back.
    await tb.write_register(error_register(port, CREDIT_STALL), STALL_CYCLES)
    device.return_np_credits = False
    before = len([piece for piece in tb.model.pieces if piece.port == port])
    events = [tb.read(address_in(port, 0xA000 + 0x1000 * index), 1, arid=6) for index in range(3)]
    await wait_for(tb, lambda: len([piece for piece in tb.model.pieces if piece.port == port])
                   >= before + 2, 2000, "reads accepted for the stalled port")
    head = [piece for piece in tb.model.pieces if piece.port == port][before + 1]
    due = head.ar.cycle + STALL_CYCLES
    await ClockCycles(dut.clk, max(0, due - tb.cycle) + 200)
    tb.model.containment.occur(port, "CREDIT_STALL", due)
    device.return_np_credits = True
    link.return_credits(FC_NONPOSTED, 8, 0)
    await wait_events(tb, events)
    await _checked(tb, port)


@cocotb.test()
async def error_count_same_cycle(dut):
    """Unexpected completions from the receive parser (another requester ID) and from the
    reassembly engine (a free tag), back to back, so that some meet in one cycle. Each one
    counts, in the error block and in the port counter."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 2
    own = tb.model.ports[port].requester_id
    mine = ErrorInjector(tb.links[port], own)
    other = ErrorInjector(tb.links[port], own ^ 0x0100)
    for index in range(200):
        mine.stray_completion(tag=0x40 + index % 64)
        other.stray_completion(tag=0x40 + index % 64)
    await wait_for(tb, lambda: not tb.links[port].rx_beats and tb.links[port].rx_current is None,
                   20000, "injected completions taken")
    await ClockCycles(dut.clk, 64)
    await tb.read_register(error_count_register(port, "UNEXPECTED_CPL"))
    await tb.read_register(counter_register(port, "unexpected"))
    await _finish(tb)


@cocotb.test()
async def late_completion_after_reuse(dut):
    """A completion after its timeout is unexpected, and one after its tag was reused fails the
    new read's checks. Both are logged with their headers."""
    ticks = 6
    tb = await containment_testbench(dut, timeout_ticks=ticks, tick_prescaler=0)
    port = 0
    period = tb.model.ports[port].tick_period(tb.build)
    device = tb.devices[port]
    device.latency = 40
    await enable_records(tb, port)

    # After its timeout, inside the quarantine
    _one_fault(device, "late", delay=(ticks + 3) * period)
    event = tb.read(address_in(port, 0x100), 2, arid=1)
    await wait_events(tb, [event])
    await ClockCycles(dut.clk, 4 * period)
    await _checked(tb, port)

    # After the tag was reused
    _one_fault(device, "stale")
    event = tb.read(address_in(port, 0x200), 2, arid=2)
    await ClockCycles(dut.clk, 2 * ticks * period + 4 * period)
    for index in range(2 * tb.build.tags):
        tb.read(address_in(port, 0x8000 + 0x40 * index), 1, arid=3)
    await _idle(tb)
    await _checked(tb, port)
    await _finish(tb)


@cocotb.test()
async def poisoned_mid_request(dut):
    """A 4 KB read whose middle completion is poisoned: error beats only from its cells, the
    POISONED_CPL kind with that completion's header, and no containment."""
    tb = await containment_testbench(dut, mrrs=4096, timeout_ticks=TICKS, tick_prescaler=0)
    port = 3 % tb.build.ports
    device = tb.devices[port]
    device.latency = 100
    device.order = "fifo"
    await enable_records(tb, port)
    _one_fault(device, "poison", index=31)
    beats = 4096 // tb.build.beat_bytes
    event = tb.read(address_in(port, 0x10000), beats, arid=4)
    await wait_events(tb, [event])
    await _checked(tb, port)
    await _finish(tb)
