"""Error kinds of the port error block: status, mask, severity, count, header log and records."""

import cocotb
from cocotb.triggers import ClockCycles

from env.device import MSG_ERR_COR, MSG_ERR_FATAL, MSG_ERR_NONFATAL, ErrorInjector
from env.events import link_down
from model.errors import (CONTAIN_CTRL, CONTAIN_FATAL_MSG, CONTAIN_NONFATAL_MSG, ERR_MASK,
                          ERR_SEVERITY0, ERR_SEVERITY1, KIND, error_count_register,
                          error_register, severity_reset)
from model.registers import COUNTERS, counter_register

from .common import address_in, containment_testbench, settle_and_check
from .contain_common import (check_error_block, check_records, clear_errors,
                             credit_stall_trigger, enable_records, request_release,
                             wait_contained, wait_events, wait_for, wait_released)

TICKS = 12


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
                           ("mid_rcb", {}), ("drop", {}), ("tc_extra", {})):
        _one_fault(device, fault, **options)
        event = tb.read(address_in(port, 0x4000 + 0x40 * len(device.requests)), 4, arid=1)
        await wait_events(tb, [event])
        await _idle(tb)
        tb.log.info(f"fault {fault}: error counts "
                    f"{[count for count in tb.model.containment.blocks[port].counts]}")
        await _checked(tb, port)
    device.fault_plan = None

    # Unexpected completion
    injector.stray_completion()
    await ClockCycles(dut.clk, 64)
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
    await _finish(tb)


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
