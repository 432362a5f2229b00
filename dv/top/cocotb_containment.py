"""Port containment: triggers, answers to outstanding and new reads, release."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from env.device import CONFIG_WRITES, MSG_ERR_FATAL, ErrorInjector, Stream
from env.events import link_down
from env.link import FC_NONPOSTED, FC_POSTED
from env.testbench import Testbench
from env.testbench import build_from_env, ecam_address, port_buses
from model.containment import ANSWER_MARGIN
from model.errors import (CONTAIN_CTRL, CONTAIN_COUNT, CONTAIN_FATAL_MSG, CONTAIN_STATUS,
                          CREDIT_STALL, ERR_SEVERITY0, LATE_DROPPED, STATE_FLUSHING,
                          error_register)
from model.frontend import RESP_SLVERR
from model.registers import STATUS, TAGS_OUT, counter_register, port_register

from .common import (address_in, containment_testbench, pause_pattern, settle_and_check,
                     target_line)
from .contain_common import (Traffic, answer_report, check_error_block, check_records,
                             credit_stall_trigger, grace, hold, message_bits, read_state,
                             request_release, resume, trigger, wait_contained, wait_events,
                             wait_for, wait_released, wait_tasks)
from .write_helpers import set_mps, wait_b, writes_done

TICKS = 40
READ_BYTES = 256


def _slow_device(tb, port, latency=3000):
    device = tb.devices[port]
    device.latency = latency
    device.jitter = latency // 4
    device.split = "rcb"
    device.order = "random"


async def _outstanding_reads(tb, port, count, beats=4, first_id=0):
    events = []
    for index in range(count):
        events.append(tb.read(address_in(port, 0x1000 * index + 0x40 * (index % 4)), beats,
                              arid=first_id + index % 16))
    await wait_for(tb, lambda: len(tb.model.port_models[port].open) >= min(count, 16), 20000,
                   f"{min(count, 16)} reads issued on port {port}")
    return events


async def _finish(tb, ports=None):
    await tb.wait_idle(limit=100000)
    await check_error_block(tb, ports)
    check_records(tb)
    await settle_and_check(tb)


@cocotb.test()
async def contain_trigger_basic(dut):
    """Software trigger with reads outstanding, new reads answered locally, late completions
    dropped, release and reads again."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 1
    _slow_device(tb, port)
    await _outstanding_reads(tb, port, 64)
    tb.followers[port].enabled = False
    cycle = await trigger(tb, port)
    tb.log.info(f"port {port} triggered at {cycle}")
    await tb.read_register(port_register(port, STATUS))
    await tb.read_register(error_register(port, CONTAIN_STATUS))

    # New reads while contained, to the contained port and to another
    events = [tb.read(address_in(port, 0x80000 + 0x100 * index), 2, arid=0x20)
              for index in range(8)]
    events += [tb.read(address_in(0, 0x80000 + 0x100 * index), 2, arid=0x21)
               for index in range(8)]
    await wait_events(tb, events)
    await wait_contained(tb, port)
    await tb.read_register(port_register(port, TAGS_OUT), idle=True)
    await tb.read_register(port_register(port, STATUS))
    await tb.read_register(error_register(port, CONTAIN_COUNT))

    # A completion that arrives while contained is dropped and counted. The link is held up
    # for it, then dropped before the release, because release waits for fresh credits.
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    injector.stray_completion()
    await ClockCycles(dut.clk, 64)
    await tb.read_register(error_register(port, LATE_DROPPED))
    tb.followers[port].enabled = True
    await ClockCycles(dut.clk, 64)
    await request_release(tb, port)
    await wait_released(tb, port)

    tb.devices[port].latency = 100
    tb.devices[port].jitter = 0
    events = [tb.read(address_in(port, 0x90000 + 0x100 * index), 4, arid=0x22)
              for index in range(16)]
    await wait_events(tb, events)
    await tb.read_register(error_register(port, CONTAIN_COUNT))
    await _finish(tb)


@cocotb.test()
async def contain_release_first_cycle(dut):
    """An AR and an APB read in the first cycle after the release takes effect."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 0
    _slow_device(tb, port, 1000)
    await _outstanding_reads(tb, port, 32)
    await trigger(tb, port)
    await wait_contained(tb, port)
    await request_release(tb, port)
    follower = tb.followers[port]
    start = tb.cycle
    while not follower.falls and tb.cycle - start < 20000:
        await RisingEdge(dut.clk)
    if not follower.falls:
        tb.model.error(f"port {port}: release never took effect")
    else:
        event = tb.read(address_in(port, 0x4000), 4, arid=0x31)
        await tb.read_register(error_register(port, CONTAIN_STATUS))
        await wait_events(tb, [event])
    await wait_released(tb, port)
    tb.devices[port].latency = 50
    tb.devices[port].jitter = 0
    event = tb.read(address_in(port, 0x5000), 4, arid=0x31)
    await wait_events(tb, [event])
    await _finish(tb)


@cocotb.test()
async def contain_release_too_early(dut):
    """A release written while the flush is still held by R backpressure waits for it, reads
    back 1 until then, and a release written while running does nothing."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 2
    await request_release(tb, port)
    await tb.read_register(error_register(port, CONTAIN_CTRL))
    await tb.read_register(error_register(port, CONTAIN_STATUS))

    _slow_device(tb, port, 400)
    await _outstanding_reads(tb, port, 48, beats=8)
    r_channel = tb.host.read_if.r_channel
    r_channel.set_pause_generator(iter(lambda: True, False))
    await ClockCycles(dut.clk, 16)
    await trigger(tb, port)
    await ClockCycles(dut.clk, 64)
    await request_release(tb, port)
    for _ in range(8):
        await ClockCycles(dut.clk, 200)
        value = await tb.read_register(error_register(port, CONTAIN_CTRL))
        if not value & 2:
            tb.model.error(f"port {port}: RELEASE reads 0 while the flush is held")
        state = await read_state(tb, port)
        if state != STATE_FLUSHING:
            tb.model.error(f"port {port}: state {state} while answers are held on R")
    resume(r_channel)
    await wait_released(tb, port)
    await tb.read_register(error_register(port, CONTAIN_CTRL))
    await _finish(tb)


# A short timeout makes the answer-time limit tight, yet stays above the device latency (1500
# to 1875 cycles), so no read times out before its trigger.
ANSWER_TICKS = 8

# Reads of every size, as (beats, AXI size), with None for the full bus width
ANSWER_READ_SHAPES = ((1, 2), (1, None), (2, None), (4, None), (16, None), (64, None))

# The configuration write must still wait for its completion when the credit stall fires, so
# the limit stays below the device latency.
ANSWER_CREDIT_STALL = 1000

# PCIe reserves completion status 3, so no request allows it and the completion is malformed
RESERVED_STATUS = 3

# Model names of the episode causes, by the trigger a test asks for
ANSWER_CAUSES = {"software": "software", "fatal_error": "MALFORMED_TLP",
                 "err_fatal": "MSG_ERR_FATAL", "link_down": "LINK_DOWN",
                 "credit_stall": "CREDIT_STALL"}


def _issued(tb, pieces):
    return sum(1 for piece in pieces if piece.tag >= 0 or piece.answered_cycle >= 0)


async def _load_port_for_trigger(tb, port, rounds=6, issued=48, split_read=False):
    """Outstanding work on one port at its trigger: a device read on the DMA master with its R
    held, a configuration write waiting for its completion, memory writes whose W is held,
    and reads of every size, most of them issued. With split_read, one read has taken its
    first completion and waits for the rest. Returns the held writes, whose W is sent once
    the trigger is in."""
    device = tb.devices[port]
    if split_read:
        address = address_in(port, 0x7F0000)
        device.fault_plan = lambda request, serial: (
            {"kind": "hold_tail", "latency": 40, "tail_delay": 1 << 30}
            if request.address == address else None)
        tb.read(address, 4, arid=0x7F)
        await wait_for(tb, lambda: any(piece.ar.addr == address and 0 < piece.remaining
                                       < piece.byte_count for piece in tb.model.pieces),
                       2000, f"the first completion of the split read on port {port}")
        device.fault_plan = None

    hold(tb.memory.read_if.r_channel)
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    injector.memory_read(0x10000 + 0x1000 * port, 512, requester_id=device.bus << 8, tag=port)
    await wait_for(tb, lambda: tb.dma.reads[port] > 0, 4000,
                   f"a device read of port {port} on the DMA master")

    # The configuration write leaves first, so a port with one NP credit stalls on a read
    secondary = port_buses(port)[0]
    sent = len(device.requests)
    tb.writer.write(ecam_address(secondary, 0, 0, 0x10), 1, awid=0xE0 + port, size=2)
    await wait_for(tb, lambda: any(tlp.fmt_type in CONFIG_WRITES
                                   for _, tlp in device.requests[sent:]), 4000,
                   f"the configuration write of port {port}")
    held = [tb.writer.write(address_in(port, 0x800000 + 0x1000 * index), 4,
                            awid=0xD0 + port, hold_w=True) for index in range(2)]
    first_ar = tb.model.ar_count
    index = 0
    for _ in range(rounds):
        for beats, size in ANSWER_READ_SHAPES:
            tb.read(address_in(port, 0x1000 * index + (0x40 * (index % 4) if size is None
                                                        else 4 * (index % 16))),
                    beats, size=size, arid=0x80 + 16 * port + index % 16)
            index += 1
    await wait_for(tb, lambda: tb.model.ar_count >= first_ar + index, 20000,
                   f"{index} reads accepted for port {port}")
    pieces = [piece for piece in tb.model.pieces if piece.ar.serial > first_ar
              and piece.port == port]
    wanted = min(len(pieces), issued)
    await wait_for(tb, lambda: _issued(tb, pieces) >= wanted, 20000,
                   f"{wanted} pieces issued on port {port}")
    return held


def _bad_status_completion(tb, port):
    """A completion with a reserved status for a waiting piece, one that has taken part of its
    completions where there is one."""
    waiting = [piece for piece in tb.model.port_models[port].open
               if piece.state == "waiting" and piece.tag >= 0]
    if not waiting:
        return None, None
    started = [piece for piece in waiting if piece.remaining < piece.byte_count]
    piece = (started or waiting)[0]
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA
    tlp.requester_id = PcieId.from_int(tb.model.ports[port].requester_id)
    tlp.completer_id = PcieId(tb.devices[port].bus, 0, 0)
    tlp.tag = piece.tag
    tlp.status = RESERVED_STATUS
    tlp.byte_count = piece.remaining & 0xFFF
    tlp.lower_address = piece.expected_la
    tlp.set_data(bytes(64 - (piece.expected_la & 0x3C)))
    return piece, tlp


async def _fire(tb, port, cause):
    """Start containment of the port by the given trigger and wait until the model has it."""
    if cause == "software":
        await trigger(tb, port)
    elif cause == "fatal_error":
        piece, tlp = _bad_status_completion(tb, port)
        if tlp is None:
            tb.model.error(f"port {port}: no waiting piece for the malformed completion")
            return
        tb.log.info(f"port {port}: status {RESERVED_STATUS} completion for tag {piece.tag}, "
                    f"{piece.remaining} of {piece.byte_count} bytes still to come")
        tb.links[port].send(tlp)
    elif cause == "err_fatal":
        ErrorInjector(tb.links[port], tb.model.ports[port].requester_id).message(
            MSG_ERR_FATAL, requester_id=tb.devices[port].bus << 8)
    elif cause == "link_down":
        link_down(tb, port)
    elif cause == "credit_stall":
        head = next(piece for piece in tb.model.pieces if piece.port == port
                    and piece.answered_cycle < 0)
        due = head.ar.cycle + ANSWER_CREDIT_STALL
        if tb.cycle >= due:
            tb.model.error(f"port {port}: loaded only at {tb.cycle}, after the credit stall "
                           f"was due at {due}")
        else:
            await ClockCycles(tb.dut.clk, due - tb.cycle)
        tb.model.containment.occur(port, "CREDIT_STALL", tb.cycle)
    await wait_for(tb, lambda: tb.model.containment.current(port) is not None, 4000,
                   f"containment of port {port} by {cause}")


def _other_ports_untouched(tb, port, episode, writes):
    """Reads of the other ports in flight while the port was contained returned their data,
    their links stayed up and their writes got OKAY."""
    end = episode.release if episode.release >= 0 else tb.cycle
    for other in range(tb.build.ports):
        if other == port:
            continue
        rises = [cycle for cycle in tb.followers[other].rises if episode.trigger <= cycle <= end]
        if rises:
            tb.model.error(f"port {other}: link_disable_o rose at {rises[0]} while port {port} "
                           f"was contained")
        in_flight = [piece for piece in tb.model.pieces if piece.port == other
                     and piece.ar.cycle <= end and piece.answered_cycle >= episode.trigger
                     and getattr(piece, "contain_episode", None) is None]
        if not in_flight:
            tb.model.error(f"port {other}: no read in flight while port {port} was contained")
        failed = [piece for piece in in_flight if piece.outcome != "data"]
        if failed:
            tb.model.error(f"port {other}: {len(failed)} reads in flight while port {port} was "
                           f"contained answered {failed[0].outcome}")
    for handle in writes:
        if handle.resp != 0:
            tb.model.error(f"write to {handle.address:#x} answered {handle.resp} while port "
                           f"{port} was contained")


async def _answer_time(dut, name, cause, victims=None):
    """DR-10: every port loaded with 4 KB reads, and each victim port in turn contained by the
    given trigger with reads of every size, a configuration write, writes waiting for W and a
    device read outstanding. Each must be answered within its timeout plus 64 cycles of the
    trigger, and the other ports go on untouched."""
    tb = Testbench(dut)
    tb.model.containment.built = True
    tb.model.containment.accept_completions = True
    victims = list(range(tb.build.ports)) if victims is None else victims
    np_grant = tb.links[0].grant[FC_NONPOSTED]
    if cause == "credit_stall":
        for port in victims:
            tb.links[port].grant[FC_NONPOSTED] = (1, 0)
    await tb.start(timeout_ticks=ANSWER_TICKS, tick_prescaler=0)
    for port in range(tb.build.ports):
        _slow_device(tb, port, 1500)

    # The head of a stalled port must be the first of the loaded reads
    loaded = [port for port in range(tb.build.ports)
              if cause != "credit_stall" or port not in victims]
    traffic = Traffic(tb, loaded, beats=64, batch=4, stride=0x1000).start()
    await ClockCycles(dut.clk, 3000)
    checks = []
    for port in victims:
        other = (port + 1) % tb.build.ports
        block = tb.model.containment.blocks[port]
        severity = block.severity[0]
        if cause == "fatal_error":
            await tb.write_register(error_register(port, ERR_SEVERITY0), severity & ~3 | 2)
        elif cause == "credit_stall":
            tb.devices[port].return_np_credits = False
            await tb.write_register(error_register(port, CREDIT_STALL), ANSWER_CREDIT_STALL)
        writes = [tb.writer.write(address_in(other, 0x900000 + 0x1000 * index), 4,
                                  awid=0xC0 + other) for index in range(2)]
        if cause == "credit_stall":
            held = await _load_port_for_trigger(tb, port, rounds=2, issued=0)
        else:
            held = await _load_port_for_trigger(tb, port, split_read=cause == "fatal_error")
        await _fire(tb, port, cause)
        episode = tb.model.containment.current(port)
        tb.log.info(f"port {port} contained by {cause} at "
                    f"{episode.trigger if episode else None}")
        for handle in held:
            tb.writer.send_w(handle)
        writes += [tb.writer.write(address_in(other, 0xA00000 + 0x1000 * index), 4,
                                   awid=0xC0 + other) for index in range(2)]
        await ClockCycles(dut.clk, 200)
        resume(tb.memory.read_if.r_channel)
        await wait_contained(tb, port)
        await ClockCycles(dut.clk, 200)
        if cause == "credit_stall":
            tb.devices[port].return_np_credits = True
            tb.links[port].grant[FC_NONPOSTED] = np_grant
        await request_release(tb, port)
        await wait_released(tb, port)
        if cause == "fatal_error":
            await tb.write_register(error_register(port, ERR_SEVERITY0), severity)
        await ClockCycles(dut.clk, 500)
        if episode is not None:
            checks.append((port, episode, writes))
    await wait_tasks(tb, [cocotb.start_soon(traffic.finish())])
    await tb.writer.wait()
    for port, episode, writes in checks:
        _other_ports_untouched(tb, port, episode, writes)
    _report_answer_time(tb, name, cause, victims)
    await _finish(tb)


def _report_answer_time(tb, name, cause, victims):
    model_cause = ANSWER_CAUSES[cause]
    answers = [answer for port in victims for episode in tb.model.containment.episodes[port]
               if episode.cause == model_cause for answer in episode.answers]
    episodes = sum(1 for port in victims for episode in tb.model.containment.episodes[port]
                   if episode.cause == model_cause)
    if episodes != len(victims):
        tb.model.error(f"{episodes} episodes by {cause} on ports {victims}, "
                       f"{len(victims)} expected")
    period = tb.model.ports[0].tick_period(tb.build)
    limit = ANSWER_TICKS * period + ANSWER_MARGIN
    if not answers:
        tb.model.error(f"no outstanding request was answered after a trigger by {cause}")
        value = "no answers"
    else:
        request, elapsed, _ = max(answers, key=lambda item: item[1])
        writes = sum(1 for item in answers if hasattr(item[0], "w_beats"))
        value = (f"{elapsed} cycles worst by {cause} over {len(answers)} outstanding requests "
                 f"({len(answers) - writes} read pieces, {writes} writes) on {len(victims)} of "
                 f"{tb.build.ports} ports contained in turn")
        if elapsed > limit:
            tb.model.error(f"{'AW' if hasattr(request, 'w_beats') else 'AR'} "
                           f"{request.ar.serial} answered {elapsed} cycles after its trigger "
                           f"by {cause}, limit {limit}")
    target_line(tb, name, value, f"<= timeout plus 64 = {limit} cycles")


@cocotb.test()
async def contain_answer_time(dut):
    """Software trigger on every port in turn."""
    await _answer_time(dut, "contain_answer_time", "software")


@cocotb.test()
async def contain_answer_time_fatal_error(dut):
    """A completion with a reserved status in the middle of a read, made fatal, on port 1."""
    await _answer_time(dut, "contain_answer_time_fatal_error", "fatal_error", [1])


@cocotb.test()
async def contain_answer_time_err_fatal(dut):
    """ERR_FATAL from the device below port 2."""
    await _answer_time(dut, "contain_answer_time_err_fatal", "err_fatal", [2])


@cocotb.test()
async def contain_answer_time_link_down(dut):
    """Link down on port 3."""
    await _answer_time(dut, "contain_answer_time_link_down", "link_down", [3])


@cocotb.test()
async def contain_answer_time_credit_stall(dut):
    """NP credit stall on port 0."""
    await _answer_time(dut, "contain_answer_time_credit_stall", "credit_stall", [0])


@cocotb.test()
async def contain_answer_time_fatal_error_all_ports(dut):
    """The malformed completion on every port in turn."""
    await _answer_time(dut, "contain_answer_time_fatal_error_all_ports", "fatal_error")


@cocotb.test()
async def contain_answer_time_err_fatal_all_ports(dut):
    """ERR_FATAL on every port in turn."""
    await _answer_time(dut, "contain_answer_time_err_fatal_all_ports", "err_fatal")


@cocotb.test()
async def contain_answer_time_link_down_all_ports(dut):
    """Link down on every port in turn."""
    await _answer_time(dut, "contain_answer_time_link_down_all_ports", "link_down")


@cocotb.test()
async def contain_queued_requests(dut):
    """Murphi M11: reads queued in the port without NP credits get tags and fail at once when
    the port is contained, and the flush finishes."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0, np_credits=2)
    port = 0
    tb.devices[port].return_np_credits = False
    tb.devices[port].latency = 200
    events = [tb.read(address_in(port, 0x2000 * index), 2, arid=index % 8) for index in range(40)]
    await ClockCycles(dut.clk, 2000)
    await trigger(tb, port)
    await wait_events(tb, events)
    await wait_contained(tb, port)
    await tb.read_register(port_register(port, TAGS_OUT), idle=True)
    tb.devices[port].return_np_credits = True
    await request_release(tb, port)
    await wait_released(tb, port)
    event = tb.read(address_in(port, 0x100), 2, arid=1)
    await wait_events(tb, [event])
    await _finish(tb)


@cocotb.test()
async def contain_credit_stall(dut):
    """A queue head without NP credits for longer than CREDIT_STALL is a fatal error."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0, np_credits=1)
    port = 3
    tb.devices[port].return_np_credits = False
    await tb.write_register(error_register(port, CREDIT_STALL), 2000)
    events = [tb.read(address_in(port, 0x1000 * index), 1, arid=index % 4) for index in range(6)]
    await credit_stall_trigger(tb, port, 2000)
    await wait_events(tb, events)
    await check_error_block(tb, [port])
    tb.devices[port].return_np_credits = True
    await request_release(tb, port)
    await wait_released(tb, port)
    await _finish(tb)


@cocotb.test()
async def contain_link_down_traffic(dut):
    """One port's link goes down under traffic on every port, and the host keeps reading it.
    The other ports keep reading, the port is released and used again from the first cycle,
    and under the R-busy load the other ports fill every R cycle that the port's own answers
    leave free, as the R merge lets them."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    for device in tb.devices:
        device.latency = 800
        device.split = "rcb"
        device.rcb = 64
        device.order = "random"
    victim = 2
    beats = 256 // tb.build.beat_bytes
    busy = {"before": [0, 0], "during": [0, 0]}
    phase = ["before"]

    # The port's answers go first at the R merge, so its beats and the cycles they take are
    # left out of the figure.
    def sample(cycle):
        if phase[0] not in busy:
            return
        dut_ = tb.dut
        beat = int(dut_.s_axi_rvalid.value) and int(dut_.s_axi_rready.value)
        rid = int(dut_.s_axi_rid.value)
        if beat and (rid >= 16 * tb.build.ports or rid // 16 == victim):
            return
        busy[phase[0]][1] += 1
        if beat:
            busy[phase[0]][0] += 1

    async def feeder(port, lane):
        index = 0
        while phase[0] != "stop":
            events = [tb.read(address_in(port, 0x200000 * lane + 256 * ((index + k) % 4096)),
                              beats, arid=16 * port + lane) for k in range(16)]
            index += 16
            for event in events:
                await event.wait()

    tasks = [cocotb.start_soon(feeder(port, lane)) for port in range(tb.build.ports)
             for lane in range(12)]
    await ClockCycles(dut.clk, 3000)
    tb.clock.samplers.append(sample)
    await ClockCycles(dut.clk, 6000)

    # Link down while running
    phase[0] = "during"
    link_down(tb, victim)
    await ClockCycles(dut.clk, 6000)
    phase[0] = "after"
    await wait_contained(tb, victim)
    await tb.read_register(port_register(victim, STATUS))
    await request_release(tb, victim)
    follower = tb.followers[victim]
    start = tb.cycle
    while not follower.falls and tb.cycle - start < 20000:
        await RisingEdge(dut.clk)
    event = tb.read(address_in(victim, 0x7000), 4, arid=0xF0)
    await wait_events(tb, [event])
    await wait_released(tb, victim)
    phase[0] = "stop"
    await wait_tasks(tb, tasks)

    before = busy["before"][0] / max(1, busy["before"][1])
    during = busy["during"][0] / max(1, busy["during"][1])
    target_line(tb, "contain_link_down_r_busy", f"R {100 * during:.1f}% busy with the other "
                f"ports in the cycles port {victim} leaves free while it is contained, "
                f"{100 * before:.1f}% before", "no drop")
    if during < min(0.85, before - 0.02):
        tb.model.error(f"R busy dropped from {100 * before:.1f}% to {100 * during:.1f}% while "
                       f"port {victim} was contained")
    await _finish(tb)


# Largest drop in R busy that the other ports may see while one port is contained
R_BUSY_MARGIN = 0.02

# Device writes stay within the reset MPS of 128 bytes, because a longer one is malformed
DMA_BYTES = 128


@cocotb.test()
async def contain_r_busy_other_ports(dut):
    """The R-busy load on every port, then one port's link goes down and the port is released
    later. While it is contained the other ports keep the R busy figure they reach with that
    port idle, and their reads, writes and device requests go on."""
    tb = await containment_testbench(dut)
    tb.model.containment.accept_completions = True
    for device in tb.devices:
        device.latency = 800
        device.split = "rcb"
        device.rcb = 64
        device.order = "random"
    victim = 1
    others = [port for port in range(tb.build.ports) if port != victim]
    beats = READ_BYTES // tb.build.beat_bytes
    window = 6000
    paused = {victim: False}
    counts = {"every port": [0, 0], "port idle": [0, 0], "contained": [0, 0]}
    phase = [None]

    # Busy R cycles: every beat with every port loaded, else only the other ports' beats
    def sample(cycle):
        if phase[0] not in counts:
            return
        counts[phase[0]][1] += 1
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            rid = int(dut.s_axi_rid.value)
            if phase[0] == "every port" or (rid < 16 * tb.build.ports and rid // 16 != victim):
                counts[phase[0]][0] += 1

    stop = [False]

    async def feeder(port, lane):
        index = 0
        while not stop[0]:
            if paused.get(port):
                await ClockCycles(dut.clk, 16)
                continue
            events = [tb.read(address_in(port, 0x200000 * lane + READ_BYTES * ((index + k) % 4096)),
                              beats, arid=16 * port + lane) for k in range(16)]
            index += 16
            for event in events:
                await event.wait()

    def victim_pieces():
        return [piece for piece in tb.model.outstanding_pieces() if piece.port == victim]

    tasks = [cocotb.start_soon(feeder(port, lane)) for port in range(tb.build.ports)
             for lane in range(12)]
    await ClockCycles(dut.clk, 3000)
    tb.clock.samplers.append(sample)
    phase[0] = "every port"
    await ClockCycles(dut.clk, window)

    # The other ports' figure with the port idle and running
    phase[0] = None
    paused[victim] = True
    await wait_for(tb, lambda: not victim_pieces(), 20000, f"port {victim} to drain")
    await ClockCycles(dut.clk, 1000)
    phase[0] = "port idle"
    await ClockCycles(dut.clk, window)
    phase[0] = None
    paused[victim] = False
    await ClockCycles(dut.clk, 3000)

    # Link down under load; the host then stops sending the port its load
    paused[victim] = True
    link_down(tb, victim)
    outstanding = victim_pieces()
    await wait_contained(tb, victim)
    phase[0] = "contained"
    start = tb.cycle

    # Reads and writes to the contained port, writes and device requests on the others
    victim_reads = [tb.read(address_in(victim, 0x3000000 + 0x1000 * index), beats,
                            arid=0xF0 + index) for index in range(8)]
    victim_writes = [tb.writer.write(address_in(victim, 0x4000000 + 0x1000 * index), 4,
                                     awid=0xE8 + index) for index in range(2)]
    other_writes = []
    dma = {}
    for port in others:
        dma[port] = []
        tb.links[port].listeners.append(_CompletionCatcher(port, dma[port]))
    for round_index in range(4):
        for port in others:
            other_writes.append(tb.writer.write(
                address_in(port, 0x4000000 + 0x1000 * round_index), 4, awid=0xC0 + port))
        await ClockCycles(dut.clk, window // 8)
    for port in others:
        injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        requester = tb.devices[port].bus << 8
        address = 0x20000 + 0x1000 * port
        injector.memory_write(address, _memory_pattern(DMA_BYTES, 16 + port),
                              requester_id=requester)
        injector.memory_read(address, DMA_BYTES, requester_id=requester, tag=5)
    await ClockCycles(dut.clk, window - (tb.cycle - start))
    phase[0] = None
    contained_cycles = tb.cycle - start
    await wait_events(tb, victim_reads, limit=20000)
    if tb.model.containment.current(victim) is None:
        tb.model.error(f"port {victim} left containment before its release was written")

    await request_release(tb, victim)
    await wait_released(tb, victim)
    paused[victim] = False
    await ClockCycles(dut.clk, 3000)
    stop[0] = True
    await wait_tasks(tb, tasks, limit=100000)
    await tb.writer.wait()

    every, idle, during = (counts[name][0] / max(1, counts[name][1])
                           for name in ("every port", "port idle", "contained"))
    target_line(tb, "contain_r_busy_other_ports",
                f"R {100 * during:.1f}% busy with the other ports' reads over "
                f"{contained_cycles} cycles while port {victim} is contained, "
                f"{100 * idle:.1f}% while it is idle, {100 * every:.1f}% with every port loaded",
                f">= {100 * (idle - R_BUSY_MARGIN):.1f}% and >= 85%")
    if during < idle - R_BUSY_MARGIN or during < 0.85:
        tb.model.error(f"R busy of ports {others} fell to {100 * during:.1f}% while port "
                       f"{victim} was contained, {100 * idle:.1f}% with it idle")

    # The other ports' traffic went on, and the contained port answered everything once
    for handle in other_writes:
        if handle.resp != 0:
            tb.model.error(f"write to {handle.address:#x} answered {handle.resp} while port "
                           f"{victim} was contained")
    for handle in victim_writes:
        if handle.resp != 2:
            tb.model.error(f"write to contained port {victim} answered {handle.resp}, SLVERR "
                           f"expected")
    for port in others:
        data = b"".join(bytes(tlp.data) for tlp in dma[port] if tlp.data)
        if data != _memory_pattern(DMA_BYTES, 16 + port):
            tb.model.error(f"port {port}: device read while port {victim} was contained "
                           f"returned {len(data)} bytes, {'wrong data' if data else 'nothing'}")
    unanswered = [piece for piece in outstanding if piece.beats_sent != len(piece.beats)]
    if not outstanding:
        tb.model.error(f"no read was outstanding on port {victim} at the link down")
    if unanswered:
        tb.model.error(f"{len(unanswered)} of {len(outstanding)} reads outstanding on port "
                       f"{victim} at the link down have no complete answer")
    tb.log.info(f"{len(outstanding)} pieces outstanding on port {victim} at the link down, "
                f"{len(victim_reads)} reads and {len(victim_writes)} writes sent to it while "
                f"contained")
    await _finish(tb)


RANDOM_READ_BEATS = (1, 2, 4, 8, 16, 64)


@cocotb.test()
async def contain_repeat_random(dut):
    """Containment repeated on random ports with random causes and release times, under random
    reads of every size and random writes on every port, from fixed seeds. Some releases are
    written right after the trigger, before the flush has finished."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    generator = random.Random(tb.seed * 977 + 5)
    for device in tb.devices:
        device.latency = generator.randint(100, 2000)
        device.jitter = 200
    for port in range(tb.build.ports):
        block = tb.model.containment.blocks[port]
        await tb.write_register(error_register(port, ERR_SEVERITY0), block.severity[0] & ~3 | 2)
    traffic = Traffic(tb, range(tb.build.ports), beats=4, batch=6).start(lanes=3)
    stop = [False]
    quiet = set()
    writing = [None]

    # Reads of every size on a lane of their own per port
    async def sized_reads(port):
        rng = random.Random(tb.seed * 31 + port)
        index = 0
        while not stop[0]:
            events = []
            for _ in range(4):
                events.append(tb.read(address_in(port, 0x2000000 + 0x4000 * (index % 512)),
                                      rng.choice(RANDOM_READ_BEATS), arid=0x60 + port))
                index += 1
            for event in events:
                await event.wait()

    # One write at a time to a random port. A port whose release is due gets none, because a
    # write accepted in the cycles around a release may be answered either way.
    async def random_writes():
        rng = random.Random(tb.seed * 53 + 1)
        index = 0
        while not stop[0]:
            choices = [port for port in range(tb.build.ports) if port not in quiet]
            if not choices:
                await ClockCycles(dut.clk, 16)
                continue
            port = rng.choice(choices)
            writing[0] = port
            handle = tb.writer.write(address_in(port, 0x5000000 + 0x1000 * (index % 1024)),
                                     rng.randint(1, 16), awid=0x70 + port)
            index += 1
            await handle.done.wait()
            writing[0] = None
            await ClockCycles(dut.clk, rng.randint(0, 200))

    async def hold_writes(port):
        quiet.add(port)
        while writing[0] == port:
            await ClockCycles(dut.clk, 4)

    lanes = [cocotb.start_soon(sized_reads(port)) for port in range(tb.build.ports)]
    lanes.append(cocotb.start_soon(random_writes()))
    causes = ("software", "malformed", "fatal_message", "link_down", "fatal_severity")
    for episode in range(16):
        port = generator.randrange(tb.build.ports)
        cause = causes[generator.randrange(len(causes))]
        early_release = generator.random() < 0.3
        await ClockCycles(dut.clk, generator.randint(200, 3000))
        tb.log.info(f"episode {episode}: port {port} by {cause} at {tb.cycle}"
                    f"{', release written at once' if early_release else ''}")
        if early_release:
            await hold_writes(port)
        injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        if cause == "software":
            await trigger(tb, port)
        elif cause == "malformed":
            injector.malformed_type()
        elif cause == "fatal_message":
            injector.message(0x33, requester_id=tb.devices[port].bus << 8)
        elif cause == "link_down":
            link_down(tb, port)
        else:
            # UNEXPECTED_CPL made fatal, then a stray completion
            severity = tb.model.containment.blocks[port].severity[0] | (2 << 2)
            await tb.write_register(error_register(port, ERR_SEVERITY0), severity)
            injector.stray_completion()
        if early_release:
            # RELEASE counts only once link_disable_o is high
            await wait_for(tb, lambda: tb.model.containment.current(port) is not None
                           and tb.model.containment.disable_seen[port], 2000,
                           f"episode {episode} to start")
        else:
            await wait_contained(tb, port)

        # Late completions after the release must not contain the port again
        if cause == "fatal_severity":
            severity = tb.model.containment.blocks[port].severity[0] & ~(3 << 2) | (1 << 2)
            await tb.write_register(error_register(port, ERR_SEVERITY0), severity)
        if not early_release:
            await ClockCycles(dut.clk, generator.randint(0, 500))
            await hold_writes(port)
        await request_release(tb, port)
        await wait_released(tb, port)
        await ClockCycles(dut.clk, grace())
        quiet.discard(port)
        await check_error_block(tb, [port])
    stop[0] = True
    await wait_tasks(tb, [cocotb.start_soon(traffic.finish())] + lanes)
    await tb.writer.wait()
    worst, margin, count = answer_report(tb)
    episodes = sum(len(items) for items in tb.model.containment.episodes)
    if episodes < 16:
        tb.model.error(f"{episodes} containment episodes, 16 expected")
    tb.log.info(f"{episodes} episodes, {count} outstanding requests answered after triggers, "
                f"worst {worst and worst[1]} cycles, {margin} cycles to spare")
    await _finish(tb)


@cocotb.test()
async def contain_write_refused_at_release(dut):
    """A write that meets the contained port at the head of AW is answered SLVERR by the front
    end and sends no TLP. Its AW is taken fewer than 16 cycles before a release that finds the
    port idle, as on seed 11 of contain_repeat_random, and reads issued after its B go out
    after the release without waiting for it. A write after the release and a read behind it
    are then sent in order."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 0
    await trigger(tb, port)
    await wait_contained(tb, port)

    refused = tb.writer.write(address_in(port, 0x5000000), 1, awid=0x70)
    await refused.done.wait()
    burst = tb.model.writes.bursts[-1]
    await request_release(tb, port)
    await wait_released(tb, port)
    episode = tb.model.containment.episodes[port][-1]
    if refused.resp != RESP_SLVERR:
        tb.model.error(f"write to the contained port answered {refused.resp}, SLVERR expected")
    if not 0 <= episode.release - burst.aw.cycle < grace():
        tb.model.error(f"AW at {burst.aw.cycle} and release at {episode.release}: the write "
                       f"is not inside the {grace()} cycles before the release")

    events = [tb.read(address_in(port, 0x2000000 + 0x1000 * index), 2, arid=0x60)
              for index in range(4)]
    await wait_events(tb, events)
    live = tb.writer.write(address_in(port, 0x5001000), 4, awid=0x70)
    await live.done.wait()
    await wait_events(tb, [tb.read(address_in(port, 0x5001000), 4, arid=0x60)])
    if live.resp != 0:
        tb.model.error(f"write after the release answered {live.resp}")
    await _finish(tb)


def _memory_pattern(length, salt):
    return bytes(((index * 7) ^ salt) & 0xFF for index in range(length))


@cocotb.test()
async def contain_read_at_barrier(dut):
    """DR-7, DR-18 and Murphi MF-3: a device write still queued (AW held) ahead of the final
    completion of a host read, then containment. The write is discarded, and the complete
    read must be answered with an error, never OKAY."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 0
    device = tb.devices[port]
    device.latency = 300
    device.order = "fifo"
    aw = tb.memory.write_if.aw_channel
    aw.set_pause_generator(iter(lambda: True, False))
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    event = tb.read(address_in(port, 0x3000), 4, arid=5)
    while not tb.model.port_models[port].open:
        await ClockCycles(dut.clk, 4)
    injector.memory_write(0x2000, _memory_pattern(64, 1), requester_id=device.bus << 8)
    await ClockCycles(dut.clk, 600)
    piece = tb.model.port_models[port].open[0] if tb.model.port_models[port].open else None
    await trigger(tb, port)
    await wait_events(tb, [event])
    if piece is not None and getattr(piece, "contain_mode", None) != "error" \
            and piece.outcome == "data":
        tb.model.error("the read held at its barrier returned data after its write was "
                       "discarded")
    resume(aw)
    await wait_contained(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)
    await _finish(tb)


@cocotb.test()
async def contain_read_at_barrier_b_held(dut):
    """Murphi MF-2: a complete read waits at its barrier for a device write already on AXI,
    the memory holds B through the whole flush, and the read is still answered within its
    timeout plus 64 cycles."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 1
    device = tb.devices[port]
    device.latency = 300
    device.order = "fifo"
    b_channel = tb.memory.write_if.b_channel
    b_channel.set_pause_generator(iter(lambda: True, False))
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    event = tb.read(address_in(port, 0x3000), 4, arid=6)
    while not tb.model.port_models[port].open:
        await ClockCycles(dut.clk, 4)
    injector.memory_write(0x4000, _memory_pattern(64, 2), requester_id=device.bus << 8)
    await ClockCycles(dut.clk, 600)
    await trigger(tb, port)
    await wait_events(tb, [event])
    await request_release(tb, port)
    await ClockCycles(dut.clk, 2000)
    if tb.model.containment.current(port) is None:
        tb.model.error(f"port {port} released while its DMA write waited for B")
    resume(b_channel)
    await wait_released(tb, port)
    worst, margin, count = answer_report(tb)
    if not count:
        tb.model.error("the read held at its barrier was not answered after the trigger")
    await _finish(tb)


@cocotb.test()
async def contain_dma_release(dut):
    """DR-8: a device read is on the DMA master with R held when the port is contained. The
    release waits for it, its data is dropped, and a device read after the release returns
    its own data."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    tb.model.containment.accept_completions = True
    port = 3
    device = tb.devices[port]
    tb.memory.write(0x8000, _memory_pattern(256, 3))
    tb.memory.write(0x9000, _memory_pattern(256, 4))
    r_channel = tb.memory.read_if.r_channel
    r_channel.set_pause_generator(iter(lambda: True, False))
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    injector.memory_read(0x8000, 256, requester_id=device.bus << 8, tag=3)
    await ClockCycles(dut.clk, 400)
    if not tb.dma.reads[port]:
        tb.model.error(f"port {port}: the device read never reached the DMA master")
    await trigger(tb, port)
    await request_release(tb, port)
    await ClockCycles(dut.clk, 3000)
    if tb.model.containment.current(port) is None:
        tb.model.error(f"port {port} released with a DMA read outstanding")
    resume(r_channel)
    await wait_released(tb, port)
    seen = []
    tb.links[port].listeners.append(_CompletionCatcher(port, seen))
    injector.memory_read(0x9000, 256, requester_id=device.bus << 8, tag=3)
    await ClockCycles(dut.clk, 2000)
    data = b"".join(bytes(tlp.data) for tlp in seen)
    if data != _memory_pattern(256, 4):
        tb.model.error(f"device read after release returned {len(data)} bytes, "
                       f"{'wrong data' if data else 'nothing'}")
    await _finish(tb)


class _PostedCatcher:
    def __init__(self, port, seen):
        self.port = port
        self.seen = seen

    def on_tx_tlp(self, port, tlp, cycle):
        if port == self.port and tlp.is_posted():
            self.seen.append(cycle)


class _CompletionCatcher:
    def __init__(self, port, seen):
        self.port = port
        self.seen = seen

    def on_tx_tlp(self, port, tlp, cycle):
        if port == self.port and tlp.is_completion():
            self.seen.append(tlp)


@cocotb.test()
async def contain_mid_write_burst(dut):
    """DR-6: a fatal error after 4 beats of a 16-beat write burst. The burst still takes all
    its W beats and gets SLVERR, and a write to another port behind it completes."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 0
    posted = []
    tb.links[port].listeners.append(_PostedCatcher(port, posted))
    w_channel = tb.host.write_if.w_channel
    beats_taken = [0]

    def count_w(cycle):
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            beats_taken[0] += 1

    tb.clock.samplers.append(count_w)
    pattern = pause_pattern(tb.seed, 0.0)
    w_channel.set_pause_generator(iter(lambda: beats_taken[0] >= 4, None))
    first = tb.writer.write(address_in(port, 0x10000), 16, awid=3)
    await wait_for(tb, lambda: beats_taken[0] >= 4, 5000, "four W beats taken")
    if beats_taken[0] < 4:
        tb.model.error(f"only {beats_taken[0]} W beats taken by the write path")
    triggered = await trigger(tb, port)
    w_channel.set_pause_generator(pattern)
    second = tb.writer.write(address_in(1, 0x10000), 4, awid=3)
    if await wait_for(tb, lambda: first.done.is_set() and second.done.is_set(), 60000,
                      "B of both writes"):
        if first.resp != 2:
            tb.model.error(f"write burst cut by containment answered {first.resp}, SLVERR "
                           f"expected")
        if second.resp != 0:
            tb.model.error(f"write to port 1 after the contained burst answered "
                           f"{second.resp}")
    late = [cycle for cycle in posted if cycle > triggered + grace()]
    if late:
        tb.model.error(f"{len(late)} MWr TLPs left contained port {port}")
    await request_release(tb, port)
    await wait_released(tb, port)
    await _finish(tb)


async def _issued_read(tb, address, beats, arid):
    """Start a read and wait until its piece has left as an MRd."""
    first = tb.model.ar_count
    event = tb.read(address, beats, arid=arid)
    await wait_for(tb, lambda: tb.model.ar_count > first, 2000, f"AR of ID {arid:#x} accepted")
    piece = next(piece for piece in tb.model.pieces if piece.ar.serial == first + 1)
    await wait_for(tb, lambda: piece.tx_cycle >= 0, 4000, f"MRd of ID {arid:#x} sent")
    return event, piece


async def _held_read(tb, address, beats, arid):
    """Start a read that the per-ID target rule must keep in the front end's queue."""
    first = tb.model.ar_count
    event = tb.read(address, beats, arid=arid)
    await wait_for(tb, lambda: tb.model.ar_count > first, 2000, f"AR of ID {arid:#x} accepted")
    piece = next(piece for piece in tb.model.pieces if piece.ar.serial == first + 1)
    if not piece.ar.held:
        tb.model.error(f"AR {piece.ar.serial} of ID {arid:#x} is not held by the per-ID rule")
    return event, piece


@cocotb.test()
async def contain_release_queued_read(dut):
    """A read of an ID that is open on port 0 waits in the front end's queue while port 1 is
    contained. Released before its hold ends, it reaches the running port and gets its data,
    while the read port 1 held at the trigger gets error beats. Held until the port is
    contained, the next one is taken by the contained port and answered with errors."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    port = 1
    tb.devices[0].latency = 6000
    tb.devices[port].latency = 3000

    # Released while the read still waits in the front end
    _, first = await _issued_read(tb, address_in(0, 0x10000), 4, 0x15)
    queued_event, queued = await _held_read(tb, address_in(port, 0x20000), 4, 0x15)
    port_event, held_by_port = await _issued_read(tb, address_in(port, 0x30000), 4, 0x16)
    await trigger(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)
    if first.answered_cycle >= 0 or not queued.ar.held:
        tb.model.error(f"the first read of ID 0x15 was answered at {first.answered_cycle}, "
                       f"before the release, so the queued read was never tested")
    await wait_events(tb, [queued_event, port_event])
    if queued.tx_cycle < 0 or queued.outcome == "error":
        tb.model.error(f"AR {queued.ar.serial} queued at the release got no MRd "
                       f"(sent at {queued.tx_cycle}, outcome {queued.outcome})")
    if held_by_port.tx_cycle < 0 or getattr(held_by_port, "contain_mode", None) != "error":
        tb.model.error(f"AR {held_by_port.ar.serial} held by the port at the trigger was not "
                       f"answered with errors")

    # Handed to the contained port when its hold ends
    tb.devices[0].latency = 1500
    _, first = await _issued_read(tb, address_in(0, 0x40000), 4, 0x17)
    queued_event, queued = await _held_read(tb, address_in(port, 0x50000), 4, 0x17)
    port_event, held_by_port = await _issued_read(tb, address_in(port, 0x60000), 4, 0x18)
    await trigger(tb, port)
    await wait_events(tb, [queued_event, port_event])
    if queued.ar.hold_end < 0 or getattr(queued, "contain_mode", None) != "error":
        tb.model.error(f"AR {queued.ar.serial} handed to the contained port at "
                       f"{queued.ar.hold_end} was not answered with errors")
    await request_release(tb, port)
    await wait_released(tb, port)
    tb.devices[port].latency = 100
    event = tb.read(address_in(port, 0x70000), 4, arid=0x17)
    await wait_events(tb, [event])

    # In the port's own list when the release comes, because every tag is quarantined
    await _release_out_of_tags(tb, port)
    await _finish(tb)


# Timeout of the out-of-tags case. The quarantine lasts as long again, which leaves time for a
# whole episode between the last timeout and the first tag coming back.
QUEUED_TICKS = 10

# Enough reads to fill what the port takes in ahead of its tags, so the rest stay in the
# front end's list, yet fewer than the 32 entries of the read queue
QUEUED_READS = 24


async def _release_out_of_tags(tb, port):
    """Every tag of the port times out and is quarantined, so later reads wait in the front
    end's list for the port. The port is then contained with the link kept up, because a link
    that goes down while the port is contained ends every quarantine. The port takes the
    waiting reads, each borrows a quarantined tag and is answered with errors without an MRd.
    After the release a new read gets a tag once a quarantine ends and returns its data."""
    tb.followers[port].enabled = False
    await tb.configure(timeout_ticks=QUEUED_TICKS, tick_prescaler=0, ports=[port])
    device = tb.devices[port]
    device.latency = 100
    first = len(device.requests)
    last = first + tb.build.tags
    device.fault_plan = lambda request, serial: {"kind": "drop"} if serial < last else None
    doomed = [tb.read(address_in(port, 0xA0000 + 0x40 * index), 1, arid=0x20 + index % 8)
              for index in range(tb.build.tags)]
    await wait_for(tb, lambda: len(device.requests) >= last, 20000,
                   f"{len(doomed)} reads issued on port {port}")
    serial = tb.model.ar_count
    queued = [tb.read(address_in(port, 0xB0000 + 0x100 * index), 2, arid=0x28 + index % 8)
              for index in range(QUEUED_READS)]
    await wait_for(tb, lambda: tb.model.ar_count >= serial + len(queued), 2000,
                   f"{len(queued)} reads accepted for port {port}")
    pieces = [piece for piece in tb.model.pieces if piece.ar.serial > serial]
    await wait_events(tb, doomed)

    await trigger(tb, port)
    await wait_events(tb, queued)
    await wait_contained(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)
    for piece in pieces:
        if piece.tx_cycle >= 0 or piece.outcome != "error":
            tb.model.error(f"AR {piece.ar.serial} waiting for a tag at the trigger was sent at "
                           f"{piece.tx_cycle} and answered {piece.outcome}, error beats "
                           f"without an MRd expected")
    device.fault_plan = None
    event = tb.read(address_in(port, 0xC0000), 2, arid=0x28)
    await wait_events(tb, [event])
    tb.followers[port].enabled = True


# Posted credits granted to the stalled port's partner, header and data
STALLED_GRANT = (8, 128)
AW_STALL_LIMIT = 2000
AW_STALL_MPS = 512
AW_STALL_ROWS = 256


@cocotb.test()
async def contain_aw_head_credit_stall(dut):
    """One port's device stops returning posted credits. Its posted buffer fills, its next
    write waits at the head of AW and holds the writes of every other port, until the credit
    stall contains the port. Then the other writes resume, and every write gets its B."""
    tb = Testbench(dut)
    tb.model.containment.built = True
    port = 2
    tb.links[port].grant[FC_POSTED] = STALLED_GRANT
    await tb.start(timeout_ticks=TICKS, tick_prescaler=0)
    await set_mps(tb, AW_STALL_MPS)
    device = tb.devices[port]
    device.return_posted_credits = False
    await tb.write_register(error_register(port, CREDIT_STALL), AW_STALL_LIMIT)

    # Enough 4 KB writes for the stalled port to fill its 256 posted rows and leave one at
    # the head, then writes to every other port behind it
    stalled = [tb.writer.write(address_in(port, 0x100000 + 0x1000 * index), 64, awid=0x20)
               for index in range(6)]
    others = []
    for index in range(24):
        other = [p for p in range(tb.build.ports) if p != port][index % (tb.build.ports - 1)]
        others.append(tb.writer.write(address_in(other, 0x200000 + 0x1000 * index), 16,
                                      awid=0x21 + index % 4))

    # The stall starts when the last posted TLP that the grant allows has left
    await wait_for(tb, lambda: len(device.posted) >= 1, 4000, f"first MWr on port {port}")
    last = None
    while last != len(device.posted):
        last = len(device.posted)
        await ClockCycles(dut.clk, 200)
    stall_start = device.posted[-1][0]
    if any(handle.done.is_set() for handle in others):
        tb.model.error("a write to another port got its B while the stalled port's write "
                       "waited at the head of AW")
    due = stall_start + AW_STALL_LIMIT - 4
    if tb.cycle < due:
        await ClockCycles(dut.clk, due - tb.cycle)
    else:
        tb.model.error(f"the posted stall on port {port} was found only at {tb.cycle}, "
                       f"after its credit-stall limit ({due})")
    tb.model.containment.occur(port, "CREDIT_STALL", tb.cycle)
    contained = tb.cycle

    # Writes to the other ports resume once the port is contained
    await wait_for(tb, lambda: all(handle.done.is_set() for handle in others), 20000,
                   "B of every write to the other ports")
    answered = [burst.b_cycle for burst in tb.model.writes.bursts
                if burst.port is not None and burst.port >= 0 and burst.port != port]
    tb.log.info(f"writes to the other ports answered from {min(answered) - contained} to "
                f"{max(answered) - contained} cycles after the credit stall of port {port}")

    # The AW channel takes a write again within CREDIT_STALL plus the rows of the posted
    # buffer, the TLPs they hold and 32 cycles of the last posted TLP the port sent
    rows = AW_STALL_ROWS
    limit = AW_STALL_LIMIT + rows + rows * tb.build.beat_bytes // AW_STALL_MPS + 32
    taken = [burst.aw.cycle for burst in tb.model.writes.bursts if burst.aw.cycle > stall_start]
    if not taken:
        tb.model.error("no AW was taken after the stalled port's last posted TLP")
    else:
        wait = min(taken) - stall_start
        tb.log.info(f"first AW after the stall taken {wait} cycles after port {port}'s last "
                    f"posted TLP, limit {limit}")
        if wait > limit:
            tb.model.error(f"the AW channel took no write for {wait} cycles after port {port} "
                           f"stopped, limit {limit}")
    await wait_for(tb, lambda: all(handle.done.is_set() for handle in stalled), 20000,
                   f"B of every write to port {port}")
    await check_error_block(tb, [port])
    device.return_posted_credits = True
    await request_release(tb, port)
    await wait_released(tb, port)
    tb.writer.write(address_in(port, 0x300000), 4, awid=0x20)
    await writes_done(tb, limit=40000)
    await _finish(tb)


# Wheel period times TIMEOUT.TICKS for the late completion case, so the deadline plus one
# period is about 8000 cycles after an MRd and the old completions come well inside it
LATE_TIMEOUT_CYCLES = 4096
LATE_OFFSET = 0x10000

# Longest wait for the new ARs before the old completions are sent
OLD_COMPLETION_WAIT = 600


@cocotb.test()
async def contain_old_completions_after_release(dut):
    """The data link layer keeps the link up through containment. Reads that the flush
    answered get their completions only after the release, when the host has written new data
    to the same 64 bytes and read them again. The old completions are dropped as unexpected,
    and the new reads return the new data."""
    period = 2 * build_from_env().tags
    tb = await containment_testbench(dut, timeout_ticks=LATE_TIMEOUT_CYCLES // period,
                                     tick_prescaler=0)
    port = 0
    tb.followers[port].enabled = False
    device = tb.devices[port]
    address = address_in(port, LATE_OFFSET)
    beats = max(1, 64 // tb.build.beat_bytes)
    count = tb.build.tags if tb.model.ports[port].ten_bit_tags else min(tb.build.tags, 256)

    # The device holds the completions of the first reads
    first = len(device.requests)
    device.fault_plan = lambda request, serial: (
        {"kind": "drop"} if serial < first + count else None)
    old = [tb.read(address, beats, arid=index % 16) for index in range(count)]
    await wait_for(tb, lambda: len(device.requests) >= first + count, 20000,
                   f"{count} MRds of the first reads on port {port}")
    held = [tlp for _, tlp in device.requests[first:first + count]]
    issued = device.requests[first][0]

    await trigger(tb, port)
    await wait_events(tb, old)
    await wait_contained(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)
    if not tb.links[port].link_up or not tb.followers[port].falls:
        tb.model.error(f"port {port}: the link did not stay up through containment")
    errors = sum(1 for event in old if event.data.resp != 0)
    if errors != count:
        tb.model.error(f"{count - errors} of {count} flushed reads returned OKAY")

    # New data in the same bytes, then the same reads again
    write = tb.writer.write(address, beats, awid=3)
    await wait_for(tb, lambda: write.done.is_set(), 10000, "B of the write")
    if write.resp != 0:
        tb.model.error(f"write after the release answered {write.resp}")
    written = write.written(tb.build.beat_bytes)
    new_data = bytes(written[address + offset] for offset in range(64))
    device.latency = 1000
    serial = tb.model.ar_count
    new = [tb.read(address, beats, arid=index % 16) for index in range(count)]

    # The old completions, inside the deadline plus one timeout period of their tags. The port
    # takes no new read while every tag is quarantined, so the AR channel stalls once the read
    # queue is full, and the completions are sent without waiting for every AR.
    start = tb.cycle
    while tb.model.ar_count < serial + count and tb.cycle < start + OLD_COMPLETION_WAIT:
        await ClockCycles(dut.clk, 4)
    late = tb.cycle
    limit = issued + 2 * LATE_TIMEOUT_CYCLES - 2 * period - count
    if late > limit:
        tb.model.error(f"old completions sent at {late}, past the tags' deadline plus one "
                       f"period ({limit})")
    unexpected = tb.model.registers.counters[port]["unexpected"]
    for request in held:
        for completion in device.complete(request, None):
            tb.links[port].send(completion)
    tb.log.info(f"{count} old completions sent at {late}, {late - issued} cycles after the "
                f"first MRd")

    await wait_events(tb, new, limit=40000)
    wrong = [index for index, event in enumerate(new)
             if event.data.resp != 0 or bytes(event.data.data) != new_data]
    if wrong:
        event = new[wrong[0]]
        tb.model.error(f"{len(wrong)} of {count} reads after the release did not return the "
                       f"written data, first read {wrong[0]} with RRESP {event.data.resp}")
    dropped = tb.model.registers.counters[port]["unexpected"] - unexpected
    if dropped != count:
        tb.model.error(f"the model counts {dropped} of {count} old completions as unexpected")
    await tb.read_register(counter_register(port, "unexpected"))
    await _finish(tb)


# One tag, the shortest tick and a two-tick timeout make the answer-time limit as tight as the
# flush rule allows
ONE_TAG_TICKS = 2
ONE_TAG_READS = 8


def _one_tag_shape(build):
    """Reads of 1 KiB at MRRS 512, two pieces each, where R can carry all of them in half the
    answer-time limit. The min build's R needs 256 cycles for 8 KiB against a limit of 192, so
    there the reads are 256 bytes at MRRS 128, still two pieces each."""
    period = 2 * build.tags
    if ONE_TAG_READS * 1024 // build.beat_bytes <= ONE_TAG_TICKS * period // 2:
        return 1024, 512
    return 256, 128


@cocotb.test()
async def contain_answer_tag_limit_one(dut):
    """With TAG_LIMIT 1 the pieces of eight reads of two pieces each wait for the one tag when
    the port is triggered just after its first MRd. Every read must be answered within its
    timeout plus 64 cycles of the trigger, although most of its pieces never had a tag."""
    read_bytes, mrrs = _one_tag_shape(build_from_env())
    tb = await containment_testbench(dut, timeout_ticks=ONE_TAG_TICKS, tick_prescaler=0,
                                     tag_limit=1, mrrs=mrrs)
    port = 0
    device = tb.devices[port]
    device.latency = 20000
    beats = read_bytes // tb.build.beat_bytes
    first = len(device.requests)
    serial = tb.model.ar_count
    events = [tb.read(address_in(port, 0x20000 + 0x1000 * index), beats, arid=index)
              for index in range(ONE_TAG_READS)]
    await wait_for(tb, lambda: len(device.requests) > first, 4000, f"first MRd on port {port}")
    await ClockCycles(dut.clk, 4)
    await trigger(tb, port)
    episode = tb.model.containment.current(port)
    await wait_events(tb, events, limit=20000)

    pieces = [piece for piece in tb.model.pieces if piece.ar.serial > serial]
    settings = tb.model.ports[port]
    limit = settings.timeout_ticks * settings.tick_period(tb.build) + ANSWER_MARGIN
    if episode is None:
        tb.model.error(f"port {port}: the trigger started no episode")
    elif len(pieces) != 2 * ONE_TAG_READS:
        tb.model.error(f"{len(pieces)} pieces for {ONE_TAG_READS} reads of {read_bytes} "
                       f"bytes, {2 * ONE_TAG_READS} expected at MRRS {mrrs}")
    else:
        worst = max(pieces, key=lambda piece: piece.answered_cycle)
        elapsed = worst.answered_cycle - episode.trigger
        target_line(tb, "contain_answer_tag_limit_one",
                    f"last of {ONE_TAG_READS} reads answered {elapsed} cycles after the trigger",
                    f"<= timeout plus 64 = {limit} cycles")
        late = [piece for piece in pieces if piece.answered_cycle - episode.trigger > limit]
        if late:
            tb.model.error(f"{len(late)} of {len(pieces)} pieces answered later than {limit} "
                           f"cycles after the trigger, the last at {elapsed}")
    await wait_contained(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)
    await _finish(tb)


# Timeout of the late-hold case, short enough that a read the port lost fails soon
HELD_TIMEOUT_CYCLES = 4096
HELD_ID = 11

# A read that reaches the port after its last clean pass must be answered within a clean pass
# of the walk and this many cycles for its MRd, its data and R
HELD_ANSWER_SLACK = 400

# No port window covers this address, so the local responder answers it with DECERR
UNDECODED_ADDRESS = 0x1000


@cocotb.test()
async def contain_release_after_late_hold_end(dut):
    """Read Y waits in the front end's queue behind read X of its ID at another target while
    its own port B is contained after a clean pass. X then returns RLAST, Y reaches B, and the
    release of B is written 20 cycles later (8 on 32 tags). Y must be answered by the flush before the
    release or get its MRds and data from the running port, within a clean pass of the walk
    and a few hundred cycles of the release write. On a one-port build X goes to the local
    responder, and R is held until B is contained."""
    period = 2 * build_from_env().tags
    tb = await containment_testbench(dut, timeout_ticks=HELD_TIMEOUT_CYCLES // period,
                                     tick_prescaler=0)
    two_ports = tb.build.ports > 1
    port = 1 if two_ports else 0
    tb.devices[port].latency = 100
    r_channel = tb.host.read_if.r_channel

    # X keeps ID 11 open at its target, and Y of ID 11 waits behind it
    if two_ports:
        tb.devices[0].latency = 1500
        _, first = await _issued_read(tb, address_in(0, 0x10000), 4, HELD_ID)
    else:
        hold(r_channel)
        serial = tb.model.ar_count
        tb.read(UNDECODED_ADDRESS, 4, arid=HELD_ID)
        await wait_for(tb, lambda: tb.model.ar_count > serial, 2000, "AR of the local read")
        first = next(piece for piece in tb.model.pieces if piece.ar.serial == serial + 1)
    beats = 1024 // tb.build.beat_bytes
    held_event, held = await _held_read(tb, address_in(port, 0x20000), beats, HELD_ID)
    pieces = [piece for piece in tb.model.pieces if piece.ar is held.ar]

    await trigger(tb, port)
    await wait_contained(tb, port)
    if first.answered_cycle >= 0:
        tb.model.error(f"X was answered at {first.answered_cycle}, before port {port} was "
                       f"contained, so Y never met the contained port")
    if not two_ports:
        resume(r_channel)
    await wait_for(tb, lambda: first.answered_cycle >= 0, 8000, "RLAST of X")
    # The release must land within a pass of the walk after Y's first piece took its tag
    wait = first.answered_cycle + min(20, tb.build.tags // 4) - tb.cycle
    if wait > 0:
        await ClockCycles(dut.clk, wait)
    written = await request_release(tb, port)
    tb.log.info(f"X returned RLAST at {first.answered_cycle}, release of port {port} written "
                f"at {written}")

    limit = 2 * tb.build.tags + 16 + HELD_ANSWER_SLACK
    if await wait_for(tb, lambda: held_event.is_set(), limit, "the answer to Y"):
        await wait_released(tb, port)
        release = tb.followers[port].falls[-1]
        last = max(piece.answered_cycle for piece in pieces)
        outcomes = {piece.outcome for piece in pieces}
        tb.log.info(f"Y answered {last - written} cycles after the release write with "
                    f"{sorted(outcomes)}, release took effect at {release}")
        if outcomes == {"error"}:
            if last >= release:
                tb.model.error(f"Y answered with errors at {last}, after the release at "
                               f"{release}")
        elif outcomes == {"data"}:
            unsent = [piece for piece in pieces if piece.tx_cycle < release]
            if unsent:
                tb.model.error(f"{len(unsent)} of {len(pieces)} pieces of Y got data without "
                               f"an MRd after the release at {release}")
        else:
            tb.model.error(f"Y answered partly with errors and partly with data: "
                           f"{[piece.outcome for piece in pieces]}")
    else:
        await wait_events(tb, [held_event], limit=4 * HELD_TIMEOUT_CYCLES)
        tb.log.info(f"Y answered at {max(piece.answered_cycle for piece in pieces)} with "
                    f"{[piece.outcome for piece in pieces]}")
        await wait_released(tb, port)
    await _finish(tb)


# Timeout of the late-completion case, long enough for every read to be outstanding at the
# trigger, and a device latency past one timeout and inside the quarantine that follows
QUARANTINE_CASE_TIMEOUT = 1024


async def _link_up_quarantine_testbench(dut):
    """Port 0 with the link kept up through containment, a timeout of about
    QUARANTINE_CASE_TIMEOUT cycles and a device that answers a quarter of a timeout past it,
    inside the quarantine that follows. Returns the testbench, the port, its device, the
    number of usable tags and the timeout in cycles."""
    period = 2 * build_from_env().tags
    ticks = max(4, QUARANTINE_CASE_TIMEOUT // period)
    tb = await containment_testbench(dut, timeout_ticks=ticks, tick_prescaler=0)
    port = 0
    timeout = ticks * tb.model.ports[port].tick_period(tb.build)
    device = tb.devices[port]
    device.latency = timeout + timeout // 4
    device.jitter = 0
    tb.followers[port].enabled = False
    return tb, port, device, min(tb.build.tags, 256), timeout


@cocotb.test()
async def contain_late_completion_after_release(dut):
    """The data link layer keeps the link up through containment. Every usable tag has a read
    of the same bytes outstanding at the trigger, and the device answers them only after the
    release, once the host has written new data there and read it again as many times. The
    old completions are dropped as unexpected and the new reads return the new data."""
    tb, port, device, usable, timeout = await _link_up_quarantine_testbench(dut)
    address = address_in(port, 0x20000)

    old = [tb.read(address, 1, arid=index % 16) for index in range(usable)]
    await wait_for(tb, lambda: len(device.requests) >= usable, 20000,
                   f"{usable} reads issued on port {port}")
    held = [Stream(stream.ready, list(stream.tlps), stream.tag) for stream in device.streams]
    await trigger(tb, port)
    await wait_events(tb, old)
    await wait_contained(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)

    # The device still holds the old completions, which the disable did not cancel here, and
    # answers new requests at once
    device.streams.extend(held)
    device.latency = 100
    write = tb.writer.write(address, 1, awid=0x3)
    await wait_b(tb, write)
    new = [tb.read(address, 1, arid=index % 16) for index in range(usable)]
    await wait_events(tb, new, limit=6 * timeout + 20000)

    # Expected bytes from the device's memory, which holds the write
    expected = bytes(device.read_byte(address + offset) for offset in range(tb.build.beat_bytes))
    wrong = [index for index, event in enumerate(new)
             if int(event.data.resp) != 0 or bytes(event.data.data) != expected]
    if wrong:
        tb.model.error(f"{len(wrong)} of {usable} reads after the release did not return the "
                       f"written data, first read {wrong[0]}: resp {int(new[wrong[0]].data.resp)}")
    if min(stream.ready for stream in held) > min(piece.tx_cycle for piece in tb.model.pieces
                                                  if piece.ar.serial > usable):
        tb.model.error("the old completions came only after the new reads were sent")
    dropped = await tb.read_register(error_register(port, LATE_DROPPED))
    tb.log.info(f"late completions dropped while contained: {dropped}")
    await _finish(tb)


@cocotb.test()
async def contain_release_behind_issued_piece(dut):
    """A read of ID 11 is open at port A when the host reads port B with ID 11, so that read
    waits in the front end's queue while B is triggered and reaches contained. A's device then
    answers, and the held read reaches B, whose read engine issues its pieces while B is
    contained. The release is written at distances from 0 to 45 cycles after A's RLAST. Each
    time the held read is either flushed before the release or sent after it, and answered
    well within a timeout."""
    tb = await containment_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    if tb.build.ports < 2:
        return
    first_port, port = 0, 1
    tb.devices[first_port].latency = 600
    tb.devices[first_port].jitter = 0
    tb.devices[port].latency = 100
    tb.devices[port].jitter = 0
    beats = 16
    for step, distance in enumerate(range(0, 48, 3)):
        base = 0x100000 + 0x10000 * step
        open_event, _ = await _issued_read(tb, address_in(first_port, base), 1, 11)
        held_event, held = await _held_read(tb, address_in(port, base + 0x1000), beats, 11)
        await trigger(tb, port)
        await wait_contained(tb, port)
        await wait_events(tb, [open_event])
        await ClockCycles(dut.clk, distance)
        release = await request_release(tb, port)
        await wait_released(tb, port)
        if not await wait_events(tb, [held_event], limit=4000):
            tb.model.error(f"distance {distance}: held read not answered 4000 cycles after "
                           f"the release written at {release}")
        tb.log.info(f"distance {distance}: held read sent at {held.tx_cycle}, answered "
                    f"{held.outcome} at {held.answered_cycle}, release written at {release}")
    await _finish(tb)


async def _answer_time_tag_limit(dut, link_up):
    """One tag under TAG_LIMIT, the shortest tick and a timeout of two ticks. Eight reads of
    two pieces each wait for that tag when the trigger comes a few cycles after the first
    MRd, and every piece must be answered within the timeout plus 64 cycles."""
    tb = await containment_testbench(dut, tag_limit=1, timeout_ticks=2, tick_prescaler=0,
                                     mrrs=512 if build_from_env().beat_bytes == 64 else 128)
    port = 0
    device = tb.devices[port]
    device.latency = 20000
    device.jitter = 0
    tb.followers[port].enabled = not link_up
    beats = 16 if tb.build.beat_bytes == 64 else 8
    events = [tb.read(address_in(port, 0x40000 + 0x1000 * index), beats, arid=index)
              for index in range(8)]
    await wait_for(tb, lambda: len(device.requests) >= 1, 4000, "first MRd")
    await ClockCycles(dut.clk, 4)
    cycle = await trigger(tb, port)
    await wait_events(tb, events)
    worst, margin, count = answer_report(tb)
    if worst is not None:
        tb.log.info(f"{count} answers, the last {worst[1]} cycles after the trigger at {cycle}, "
                    f"margin {margin}")
    await wait_contained(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)
    device.latency = 100
    await _finish(tb)


@cocotb.test()
async def contain_answer_time_tag_limit(dut):
    """Pieces waiting for the one tag of TAG_LIMIT 1 are answered in time, link taken down."""
    await _answer_time_tag_limit(dut, link_up=False)


@cocotb.test()
async def contain_answer_time_tag_limit_link_up(dut):
    """As contain_answer_time_tag_limit, with the link kept up, so the first tag stays
    quarantined."""
    await _answer_time_tag_limit(dut, link_up=True)


@cocotb.test()
async def contain_read_without_tag_link_up(dut):
    """The link stays up through containment, every usable tag has a read outstanding at the
    trigger and four more reads wait in the port for a tag. Every read must be answered within
    its timeout plus 64 cycles of the trigger."""
    tb, port, device, usable, timeout = await _link_up_quarantine_testbench(dut)
    events = [tb.read(address_in(port, 0x30000 + 0x40 * index), 1, arid=index % 16)
              for index in range(usable + 4)]
    await wait_for(tb, lambda: len(device.requests) >= usable, 20000,
                   f"{usable} reads issued on port {port}")
    await ClockCycles(dut.clk, 16)
    await trigger(tb, port)
    await wait_events(tb, events, limit=6 * timeout + 20000)
    worst, margin, count = answer_report(tb)
    if worst is not None:
        tb.log.info(f"{count} answers, the last {worst[1]} cycles after the trigger, "
                    f"margin {margin}")
    await wait_contained(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)
    device.latency = 100
    await _finish(tb)


# Reads queued for a tag at a trigger while the link stays up. The device holds every read far
# past the test, and the trigger comes this many cycles after the queued reads' ARs.
QUEUED_TIMEOUT_TICKS = 2
QUEUED_READS = 8
QUEUED_DEVICE_HOLD = 40000
QUEUED_TRIGGER_DELAY = 40
QUEUED_ID = 0x3

# The default build's shortest tick on every build. The min build's own shortest tick (64
# cycles) would let the held reads expire while the flush walk is still on its way to them.
QUEUED_TICK_CYCLES = 512

# Device latency after the release
QUEUED_NEW_LATENCY = 100


async def _queued_reads_link_up(dut, cause):
    """Every usable tag holds a one-beat read and eight more one-beat reads of the same bytes
    wait in the port for a tag when containment starts, by software or by ERR_FATAL, and the
    data link layer keeps the link up. Every read must be answered within its timeout plus 64
    cycles of the trigger. After the release the device sends the old completions, and the
    host writes new bytes there and reads them again. Every new read must return the new
    bytes."""
    tb = await containment_testbench(dut, timeout_ticks=QUEUED_TIMEOUT_TICKS,
                                     tick_prescaler=QUEUED_TICK_CYCLES, tag_limit=0)
    port = 0
    device = tb.devices[port]
    device.latency = QUEUED_DEVICE_HOLD
    device.jitter = 0
    device.order = "fifo"
    tb.followers[port].enabled = False
    usable = min(tb.build.tags, 256)
    address = address_in(port, 0x30000)
    if cause == "err_fatal":
        await tb.write_register(error_register(port, CONTAIN_CTRL),
                                message_bits(tb, port) | CONTAIN_FATAL_MSG)

    # One read per usable tag, then reads that find no tag
    held = [tb.read(address, 1, arid=index % 16) for index in range(usable)]
    await wait_for(tb, lambda: len(device.requests) >= usable, 20000,
                   f"{usable} reads issued on port {port}")
    accepted = tb.model.ar_count
    queued = [tb.read(address, 1, arid=QUEUED_ID) for _ in range(QUEUED_READS)]
    await wait_for(tb, lambda: tb.model.ar_count >= accepted + QUEUED_READS, 2000,
                   f"ARs of the {QUEUED_READS} queued reads")
    queued_pieces = [piece for piece in tb.model.pieces if piece.ar.serial > accepted]
    streams = [Stream(stream.ready, list(stream.tlps), stream.tag) for stream in device.streams]
    await ClockCycles(dut.clk, QUEUED_TRIGGER_DELAY)
    await _fire(tb, port, cause)
    episode = tb.model.containment.current(port)
    if episode is None:
        raise AssertionError(f"port {port} was not contained by {cause}")
    sent = [piece for piece in queued_pieces if piece.tx_cycle >= 0]
    if sent:
        tb.model.error(f"{len(sent)} of the queued reads sent an MRd before the trigger, so "
                       f"they did not wait for a tag")

    # Answer time of the queued reads
    period = tb.model.ports[port].tick_period(tb.build)
    limit = QUEUED_TIMEOUT_TICKS * period + ANSWER_MARGIN
    await wait_events(tb, held + queued, limit=4 * limit + 20000)
    rise = tb.followers[port].rises[-1] if tb.followers[port].rises else None
    answers = [piece.answered_cycle for piece in queued_pieces]
    if min(answers) < 0:
        tb.model.error(f"queued reads unanswered: {answers}")
    last = max(answers)
    value = (f"last of {QUEUED_READS} queued reads answered {last - episode.trigger} cycles "
             f"after the trigger by {cause} in cycle {episode.trigger} "
             f"({None if rise is None else last - rise} after link_disable_o rose)")
    target_line(tb, f"contain_queued_reads_link_up ({cause})", value,
                f"<= timeout plus 64 = {limit} cycles")
    late = [piece for piece in queued_pieces if piece.answered_cycle - episode.trigger > limit]
    if late:
        tb.model.error(f"{len(late)} of {QUEUED_READS} reads queued for a tag answered more "
                       f"than {limit} cycles after the trigger, the last "
                       f"{last - episode.trigger} cycles after it")
    await wait_contained(tb, port)
    await request_release(tb, port)
    await wait_released(tb, port)

    # The old completions arrive after the release and must leave nothing behind, so the new
    # reads, sent once they are in, return the bytes written after the release
    for stream in streams:
        stream.ready = tb.cycle
    device.streams.extend(streams)
    await wait_for(tb, device.idle, 4 * len(streams) + 4000, "the old completions")
    tb.log.info(f"{len(streams)} old completions taken by cycle {tb.cycle}")
    device.latency = QUEUED_NEW_LATENCY
    device.order = "random"
    write = tb.writer.write(address, 1, awid=QUEUED_ID)
    await wait_b(tb, write)
    new = [tb.read(address, 1, arid=index % 16) for index in range(usable + QUEUED_READS)]
    await wait_events(tb, new, limit=8 * limit + 20000)
    expected = bytes(device.read_byte(address + offset) for offset in range(tb.build.beat_bytes))
    wrong = [index for index, event in enumerate(new)
             if int(event.data.resp) != 0 or bytes(event.data.data) != expected]
    if wrong:
        first = new[wrong[0]]
        tb.model.error(f"{len(wrong)} of {len(new)} reads after the release did not return the "
                       f"bytes written after it, first read {wrong[0]}: resp "
                       f"{int(first.data.resp)}")
    await _finish(tb)


@cocotb.test()
async def contain_queued_reads_link_up(dut):
    await _queued_reads_link_up(dut, "software")


@cocotb.test()
async def contain_queued_reads_link_up_err_fatal(dut):
    await _queued_reads_link_up(dut, "err_fatal")


# A release written around the moment a piece of a contained port waits for a loan. The
# timeout is about LOAN_TIMEOUT cycles on every build, and port A's device answers the read
# that holds the swept read this many cycles after its MRd, once port B is contained.
LOAN_TIMEOUT = 2048
LOAN_HOLD_LATENCY = 1536
LOAN_OFFSETS = range(-6, 24)
LOAN_ID = 11

# A piece answered with errors before the release can still have beats in the port's R
# output buffer when link_disable_o falls, three at most, and the R merge adds a few cycles.
LOAN_R_SLACK = 8

# Device latency for requests sent after the release
LOAN_NEW_LATENCY = 100


async def _loan_step(tb, first_port, port, usable, offset, step):
    """One release of the sweep: returns the held read's piece, the cycle of the trigger, the
    fall of link_disable_o, the RLAST that ended the hold and the cycle the release write
    finished."""
    device = tb.devices[port]
    base = 0x200000 + 0x40000 * step

    # Port A holds a read of the swept ID, so the read of port B waits in the front end
    tb.devices[first_port].latency = LOAN_HOLD_LATENCY
    open_event, opener = await _issued_read(tb, address_in(first_port, base), 1, LOAN_ID)
    held_event, held = await _held_read(tb, address_in(port, base + 0x1000), 1, LOAN_ID)

    # Every usable tag of B holds a one-beat read of the same Lower Address, which the device
    # keeps until after the release
    device.latency = 10 ** 7
    first = len(device.requests)
    fill = [tb.read(address_in(port, base + 0x2000 + 0x80 * index), 1, arid=index % 8)
            for index in range(usable)]
    await wait_for(tb, lambda: len(device.requests) >= first + usable, 20000,
                   f"{usable} reads issued on port {port}")
    device.latency = LOAN_NEW_LATENCY
    streams = [Stream(stream.ready, list(stream.tlps), stream.tag) for stream in device.streams]

    cycle = await trigger(tb, port)
    await wait_events(tb, fill)
    await wait_contained(tb, port)

    # The release write lands `offset` cycles after the expected RLAST of A's read
    due = opener.tx_cycle + LOAN_HOLD_LATENCY + offset
    if tb.cycle >= due:
        tb.model.error(f"offset {offset}: port {port} contained only at {tb.cycle}, after the "
                       f"release was due at {due}")
    else:
        await ClockCycles(tb.dut.clk, due - tb.cycle)
    release = await request_release(tb, port)
    await wait_released(tb, port)
    fall = tb.followers[port].falls[-1]

    # The completions of the flushed reads come after the release, to quarantined tags
    for stream in streams:
        stream.ready = tb.cycle
    device.streams.extend(streams)
    await wait_events(tb, [open_event, held_event], limit=4 * LOAN_TIMEOUT + 20000)
    return held, held_event, cycle, fall, opener.answered_cycle, release


def _check_loan_step(tb, port, offset, held, event, trigger_cycle, fall, rlast, release):
    """The held read is answered once, either with error beats before the release or with
    its own MRd after it and the device's bytes."""
    settings = tb.model.ports[port]
    limit = settings.timeout_ticks * settings.tick_period(tb.build) + ANSWER_MARGIN
    resp = int(event.data.resp)
    outcome = "normal" if resp == 0 else "error"
    tb.log.info(f"offset {offset}: RLAST of the holding read at {rlast}, release written at "
                f"{release} ({release - rlast:+d}), link_disable_o fell at {fall}, held read "
                f"sent at {held.tx_cycle} and answered {outcome} at {held.answered_cycle}")
    if outcome == "error":
        if held.tx_cycle >= 0:
            tb.model.error(f"offset {offset}: held read answered with errors after its MRd at "
                           f"{held.tx_cycle}")
        if held.answered_cycle > fall + LOAN_R_SLACK:
            tb.model.error(f"offset {offset}: held read answered with errors at "
                           f"{held.answered_cycle}, after the release at {fall}")
        if held.answered_cycle - trigger_cycle > limit:
            tb.model.error(f"offset {offset}: held read answered "
                           f"{held.answered_cycle - trigger_cycle} cycles after the trigger, "
                           f"limit {limit}")
        return outcome
    if held.tx_cycle < fall:
        tb.model.error(f"offset {offset}: held read answered OKAY, but its MRd left at "
                       f"{held.tx_cycle}, before the release at {fall}")
    device = tb.devices[port]
    expected = bytes(device.read_byte(held.ar.addr + index)
                     for index in range(tb.build.beat_bytes))
    if bytes(event.data.data) != expected:
        tb.model.error(f"offset {offset}: held read answered OKAY with bytes that are not the "
                       f"device's at {held.ar.addr:#x}")
    return outcome


@cocotb.test()
async def contain_release_during_loan(dut):
    """Port B keeps its link up through containment, every usable tag is flushed into
    quarantine, and a read of ID 11 waits in the front end behind a read of that ID at port A.
    A's answer hands the read to B, whose piece finds no free tag and borrows a quarantined
    one. RELEASE is written at every cycle from 6 before to 23 after A's RLAST. The
    held read must be answered exactly once, with error beats before the release or with its
    own MRd and the device's bytes after it, and the old completions that arrive after the
    release must never be returned as data."""
    period = 2 * build_from_env().tags
    ticks = max(4, LOAN_TIMEOUT // period)
    tb = await containment_testbench(dut, timeout_ticks=ticks, tick_prescaler=0)
    if tb.build.ports < 2:
        return
    first_port, port = 0, 1
    usable = min(tb.build.tags, 256)
    for device in (tb.devices[first_port], tb.devices[port]):
        device.jitter = 0
        device.order = "fifo"
    tb.followers[port].enabled = False
    tracker = tb.model.port_models[port].tracker
    outcomes = []
    for step, offset in enumerate(LOAN_OFFSETS):
        result = await _loan_step(tb, first_port, port, usable, offset, step)
        outcomes.append(_check_loan_step(tb, port, offset, *result))

        # Every quarantine of this step ends before the next one fills the tags again
        wait = tracker.held_until() - tb.cycle
        if wait > 0:
            await ClockCycles(dut.clk, wait)
        if len(tb.model.errors) > 40:
            break
    tb.log.info(f"outcomes by offset: {list(zip(LOAN_OFFSETS, outcomes))}")
    if len(set(outcomes)) < 2:
        tb.model.error(f"every held read was answered {outcomes[0]}, so the sweep missed the "
                       f"moment the read reaches the port")
    await _finish(tb)


# Reads that wait in the port for a tag while every tag is quarantined
NO_TAG_READS = 8


@cocotb.test()
async def contain_release_with_reads_without_tag(dut):
    """Every usable tag of a port with its link up has timed out into quarantine, and eight
    reads wait in the port for a tag when software writes TRIGGER and at once RELEASE. Each
    waiting read must borrow a quarantined tag and be answered with error beats without an
    MRd, within its timeout plus 64 cycles of the trigger, and the release must not take
    effect before the last of them is answered. After the release a new read waits for a
    quarantine to end and returns the device's bytes."""
    tb = await containment_testbench(dut, timeout_ticks=QUEUED_TICKS, tick_prescaler=0)
    port = 0
    tb.followers[port].enabled = False
    device = tb.devices[port]
    device.latency = 100
    device.jitter = 0
    usable = min(tb.build.tags, 256)
    first = len(device.requests)
    last = first + usable
    device.fault_plan = lambda request, serial: {"kind": "drop"} if serial < last else None
    doomed = [tb.read(address_in(port, 0xA0000 + 0x40 * index), 1, arid=index % 8)
              for index in range(usable)]
    await wait_for(tb, lambda: len(device.requests) >= last, 20000,
                   f"{usable} reads issued on port {port}")
    await wait_events(tb, doomed)

    serial = tb.model.ar_count
    waiting = [tb.read(address_in(port, 0xB0000 + 0x100 * index), 2, arid=8 + index % 2)
               for index in range(NO_TAG_READS)]
    await wait_for(tb, lambda: tb.model.ar_count >= serial + NO_TAG_READS, 2000,
                   f"{NO_TAG_READS} reads accepted for port {port}")
    pieces = [piece for piece in tb.model.pieces if piece.ar.serial > serial]
    await ClockCycles(dut.clk, 200)
    cycle = await trigger(tb, port)
    await request_release(tb, port)
    await wait_events(tb, waiting)
    await wait_released(tb, port)
    fall = tb.followers[port].falls[-1]
    settings = tb.model.ports[port]
    limit = settings.timeout_ticks * settings.tick_period(tb.build) + ANSWER_MARGIN
    answers = [piece.answered_cycle for piece in pieces]
    tb.log.info(f"trigger at {cycle}, waiting reads answered at {answers}, link_disable_o fell "
                f"at {fall}")
    for piece in pieces:
        if piece.tx_cycle >= 0 or piece.outcome != "error":
            tb.model.error(f"AR {piece.ar.serial} without a tag at the trigger was sent at "
                           f"{piece.tx_cycle} and answered {piece.outcome}, error beats "
                           f"without an MRd expected")
        if piece.answered_cycle > fall + LOAN_R_SLACK:
            tb.model.error(f"AR {piece.ar.serial} answered at {piece.answered_cycle}, after the "
                           f"release at {fall}")
        if piece.answered_cycle - cycle > limit:
            tb.model.error(f"AR {piece.ar.serial} answered {piece.answered_cycle - cycle} cycles "
                           f"after the trigger, limit {limit}")

    device.fault_plan = None
    event = tb.read(address_in(port, 0xC0000), 2, arid=10)
    await wait_events(tb, [event], limit=4 * limit + 20000)
    await _finish(tb)
