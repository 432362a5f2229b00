"""Completion faults, timeouts, quarantine and tag reuse."""

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from env.tlp_codec import Beat, Malformed
from model.registers import counter_register

from .common import address_in, new_testbench, settle_and_check, target_line
from .contain_common import wait_for

FAULTS = ("mid_rcb", "bc_off", "la_off", "poison", "ur", "ca", "stop", "tc_extra")
TICKS = 6


@cocotb.test()
async def cpl_errors(dut):
    tb = await new_testbench(dut, timeout_ticks=TICKS, tick_prescaler=0)
    period = tb.model.ports[0].tick_period(tb.build)
    for all_ones in (False, True):
        await tb.configure(timeout_ticks=TICKS, tick_prescaler=0, error_all_ones=all_ones)
        for port, device in enumerate(tb.devices):
            device.latency = 60

            def plan(request, serial, port=port):
                if serial % 3 == 1:
                    return None
                kind = FAULTS[(serial // 3 + port) % len(FAULTS)]
                return {"kind": kind, "index": serial % 2 + 1 if kind != "bc_off" else 0}

            device.fault_plan = plan
        for index in range(48):
            port = index % tb.build.ports
            tb.read(address_in(port, 0x10000 * (index + 1) + 0x40 * (index % 3)), 6,
                    arid=index % 8)
        await tb.wait_idle(limit=4 * TICKS * period + 20000)

    # Completions that must be dropped: unknown tag, other requester, locked, 4-DW header
    tb.devices[0].fault_plan = None
    stray = Tlp()
    stray.fmt_type = TlpType.CPL_DATA
    stray.requester_id = PcieId.from_int(tb.model.ports[0].requester_id)
    stray.tag = 0x7F
    stray.byte_count = 4
    stray.set_data(b"\x11\x22\x33\x44")
    other = Tlp(stray)
    other.requester_id = PcieId.from_int(tb.model.ports[0].requester_id ^ 0x100)
    locked = Tlp(stray)
    locked.fmt_type = TlpType.CPL_LOCKED_DATA
    for tlp in (stray, other, locked):
        tb.links[0].send(tlp)
    wide = Beat(0x2000_0000_0000_0000 | (0x6A << 24) | 1, 0xDEAD, True, True, 1)
    wide.tlp = Malformed("4-DW completion header")
    tb.links[0].rx_beats.append(wide)
    await ClockCycles(dut.clk, 100)
    tb.read(address_in(0, 0x40), 2, arid=3)
    await tb.wait_idle(limit=4 * TICKS * period + 20000)
    await ClockCycles(dut.clk, 2 * TICKS * period)
    await settle_and_check(tb)


@cocotb.test()
async def timeout_window(dut):
    tb = await new_testbench(dut, timeout_ticks=4)
    samples = []
    for prescaler in (0, tb.build.tags, 3 * tb.build.tags + 17):
        await tb.configure(timeout_ticks=4, tick_prescaler=prescaler)
        period = tb.model.ports[0].tick_period(tb.build)
        device = tb.devices[0]
        late = (4 + 1) * period + 200
        plan = ["drop", None, "late", "drop", None, "stop"]
        device.fault_plan = lambda request, serial, base=len(device.requests): (
            {"kind": plan[(serial - base) % len(plan)], "delay": late}
            if plan[(serial - base) % len(plan)] else None)
        for index in range(12):
            tb.read(address_in(0, 0x1000 * index), 4, arid=index % 4)
            await ClockCycles(dut.clk, 37 * index % 97)
        await tb.wait_idle(limit=20 * period)
        for piece in tb.model.pieces:
            if piece.fail_reason == "timeout" and piece.first_r_cycle >= 0 and \
                    getattr(piece, "measured", None) is None:
                piece.measured = True
                samples.append((piece.first_r_cycle - piece.tx_cycle, period))
        await ClockCycles(dut.clk, 3 * 4 * period)
    _report_window(tb, "timeout_window", samples, 4)
    await settle_and_check(tb)


def _report_window(tb, name, samples, ticks):
    if not samples:
        tb.model.error(f"{name}: no timeout measured")
        return
    early_margin = min(elapsed - (ticks - 1) * period for elapsed, period in samples)
    late_margin = min((ticks + 1) * period - elapsed for elapsed, period in samples)
    target_line(tb, name, f"{len(samples)} timeouts answered between (T-1)P + {early_margin} "
                f"and (T+1)P - {late_margin} cycles after issue", "within one tick")
    for elapsed, period in samples:
        if not (ticks - 1) * period <= elapsed <= (ticks + 1) * period + 8:
            tb.model.error(f"{name}: timeout answered {elapsed} cycles after issue, tick "
                           f"{period}, T {ticks}")


# The doomed reads of timeout_burst_under_load must share one deadline. A lone read that is
# never answered times out at a tick, and its error answer follows that tick within one sweep
# of the hand and a few pipeline stages, so it places the ticks to within BURST_SWEEP cycles.
# The burst starts just after the latest place a tick can have, and the tick is twice the
# shortest one, so the whole burst fits before the next tick.
BURST_TICKS = 2
BURST_TICK_TAGS = 4
BURST_COUNT = 128
BURST_PIPELINE = 64

# Background reads in flight hold half the cells and a quarter of the tags, which leaves room
# for the doomed burst and still keeps the receive stream busy at 50 cycles of latency.
BURST_FEEDERS = 8
BURST_BATCH = 4
BURST_BEATS = 16


@cocotb.test()
async def timeout_burst_under_load(dut):
    """128 tags expiring in one tick while completions arrive at full rate."""
    ticks = BURST_TICKS
    tb = await new_testbench(dut, timeout_ticks=ticks, tick_prescaler=0)
    await tb.configure(timeout_ticks=ticks, tick_prescaler=BURST_TICK_TAGS * tb.build.tags)
    period = tb.model.ports[0].tick_period(tb.build)
    sweep = tb.build.tags + BURST_PIPELINE
    device = tb.devices[0]
    device.latency = 50
    device.split = "rcb"
    doomed = set()

    def plan(request, serial):
        if serial in doomed:
            return {"kind": "drop"}
        return None

    device.fault_plan = plan

    # Tick phase from a lone read on the quiet port
    doomed.add(len(device.requests))
    probe_event = tb.read(address_in(0, 0x7F000), 1, arid=7)
    await wait_for(tb, probe_event.is_set, (ticks + 2) * period, "the probe read's timeout")
    probe = next(piece for piece in tb.model.pieces if piece.ar.addr == address_in(0, 0x7F000))
    tick_latest = probe.first_r_cycle

    # Background traffic keeps the receive stream of the same port busy until every doomed
    # read has been answered
    done = []

    async def background(lane):
        index = 0
        while not done:
            events = [tb.read(address_in(0, 0x100000 * (lane + 1) + 0x400 * (index + k)),
                              BURST_BEATS, arid=1 + lane) for k in range(BURST_BATCH)]
            index += BURST_BATCH
            for event in events:
                await event.wait()

    feeders = [cocotb.start_soon(background(lane)) for lane in range(BURST_FEEDERS)]
    await ClockCycles(dut.clk, 300)
    start = tick_latest + period * ((tb.cycle - tick_latest) // period + 1) + 16
    await ClockCycles(dut.clk, start - tb.cycle)
    first = len(device.requests)
    for index in range(BURST_COUNT):
        doomed.add(first + index)
    beats_before = tb.links[0].rx_beat_count
    for index in range(BURST_COUNT):
        tb.read(address_in(0, 0x40 * index), 1, arid=8 + index % 8)

    def burst():
        return [piece for piece in tb.model.pieces if piece.fail_reason == "timeout"
                and piece is not probe]

    await ClockCycles(dut.clk, (ticks + 1) * period)
    while sum(1 for piece in burst() if piece.first_r_cycle >= 0) < BURST_COUNT \
            and tb.cycle < start + 4 * ticks * period:
        await ClockCycles(dut.clk, 64)
    last_answer = max((piece.first_r_cycle for piece in burst()), default=tb.cycle)
    busy = tb.links[0].rx_beat_count - beats_before
    window = max(1, last_answer - start)
    done.append(True)
    for feeder in feeders:
        await feeder
    await tb.wait_idle(limit=20 * period + 50000)
    tb.log.info(f"completion beats on port 0 in {100 * busy / window:.1f}% of the {window} "
                f"cycles from the burst to its last timeout answer")

    # The burst left after the latest tick the probe allows and before the next earliest one
    samples = [(piece.first_r_cycle - piece.tx_cycle, period) for piece in burst()]
    if len(samples) != BURST_COUNT:
        tb.model.error(f"{len(samples)} timeouts seen, {BURST_COUNT} expected")
    issued = sorted(piece.tx_cycle for piece in burst())
    if issued:
        tb.log.info(f"probe answered at {tick_latest}, doomed pieces issued from "
                    f"{issued[0] - start} to {issued[-1] - start} cycles after the burst "
                    f"started at {start}, tick {period}")
        if issued[-1] >= start + period - sweep - 16:
            tb.model.error(f"the doomed pieces were issued until {issued[-1]}, so some may "
                           f"have met the tick after the one at or before {start}")
    _report_window(tb, "timeout_burst_under_load", samples + [(probe.first_r_cycle
                                                               - probe.tx_cycle, period)], ticks)
    await ClockCycles(dut.clk, 3 * ticks * period)
    await settle_and_check(tb)


@cocotb.test()
async def ur_flood_32_tags(dut):
    """More UR reads than tags, with a timeout far longer than the run."""
    tb = await new_testbench(dut, timeout_ticks=16000)
    count = 4 * tb.build.tags
    tb.devices[0].fault_plan = lambda request, serial: {"kind": "ur"}
    tb.devices[0].latency = 30
    start = tb.cycle
    for index in range(count):
        tb.read(address_in(0, 0x40 * index), 1, arid=index % 4)
    period = tb.model.ports[0].tick_period(tb.build)
    await tb.wait_idle(limit=16000 * period // 4)
    elapsed = tb.cycle - start
    target_line(tb, "ur_flood_32_tags", f"{count} UR reads answered in {elapsed} cycles",
                f"under one timeout of {16000 * period} cycles")
    if elapsed >= 16000 * period // 8:
        tb.model.error(f"UR flood took {elapsed} cycles")
    await settle_and_check(tb)


@cocotb.test()
async def stale_tag_reuse(dut):
    """A completion held past its timeout and its tag's reuse is checked against the new piece."""
    ticks = 20
    tb = await new_testbench(dut, timeout_ticks=ticks, tick_prescaler=0)
    period = tb.model.ports[0].tick_period(tb.build)
    device = tb.devices[0]
    device.latency = 20
    device.fault_plan = lambda request, serial: {"kind": "stale"} if serial == 0 else None
    tb.read(address_in(0, 0x100), 2, arid=1)
    await ClockCycles(dut.clk, 2 * ticks * period + 4 * period)
    for index in range(4 * tb.build.tags):
        tb.read(address_in(0, 0x2000 + 0x40 * index), 1, arid=2)
        if index % 8 == 7:
            await ClockCycles(dut.clk, 20)
    await tb.wait_idle(limit=40 * period)
    if device.stale:
        tb.model.error(f"stale completions never released: tag {list(device.stale)} not reused")
    checked = [piece for piece in tb.model.pieces if piece.fail_reason.startswith("byte count")]
    tb.log.info(f"{len(checked)} pieces failed the Byte Count check against a stale completion")
    await ClockCycles(dut.clk, 3 * ticks * period)
    await settle_and_check(tb)


@cocotb.test()
async def tag_limit_with_quarantine(dut):
    """TAG_LIMIT 2 while the tag of a timed-out read is quarantined. The one-beat reads behind
    it may hold only the other tag until the quarantine ends."""
    ticks = 4
    tb = await new_testbench(dut, timeout_ticks=ticks, tick_prescaler=0, tag_limit=2)
    period = tb.model.ports[0].tick_period(tb.build)
    device = tb.devices[0]
    device.latency = 40
    device.fault_plan = lambda request, serial: {"kind": "drop"} if serial == 0 else None
    tb.read(address_in(0, 0x100), 1, arid=1)
    start = tb.cycle

    # Eight reads at a time until the quarantine has ended for certain
    index = 0
    while tb.cycle < start + (2 * ticks + 4) * period:
        events = [tb.read(address_in(0, 0x1000 + 0x40 * (index + step)), 1, arid=2)
                  for step in range(8)]
        index += 8
        for event in events:
            await event.wait()
    await tb.wait_idle(limit=40 * period)

    doomed = tb.model.pieces[0]
    tracker = tb.model.port_models[0].tracker
    if doomed.fail_reason != "timeout":
        tb.model.error(f"the first read ended as {doomed.outcome} {doomed.fail_reason}, not "
                       f"as a timeout")
    low, high = doomed.answered_cycle, tracker.quarantine_end(doomed)
    reads = [piece for piece in tb.model.pieces[1:] if piece.tx_cycle >= 0]
    inside = [piece for piece in reads if low < piece.tx_cycle < high]
    after = [piece for piece in reads if piece.tx_cycle >= high]
    overlapping = sum(1 for piece in after for other in after
                      if other.tx_cycle < piece.tx_cycle < other.final_rx_cycle)
    tb.log.info(f"timeout answered at {low}, quarantine ends no earlier than {high}: "
                f"{len(inside)} MRds inside it, {len(after)} after it, {overlapping} of those "
                f"sent while another was waiting")
    if len(inside) < 3:
        tb.model.error(f"only {len(inside)} MRds left while the tag was quarantined")
    await ClockCycles(dut.clk, 3 * ticks * period)
    await settle_and_check(tb)


class _LateCompletionWatch:
    """Arrival cycles of the failed read's second completion, with the unexpected count."""

    def __init__(self, tb, port):
        self.tb = tb
        self.port = port
        self.tag = None
        self.byte_count = None
        self.seen = []

    def on_rx_done(self, port, tlp, cycle):
        if port != self.port or self.tag is None or isinstance(tlp, Malformed) or tlp is None:
            return
        if tlp.tag == self.tag and tlp.byte_count == self.byte_count:
            counters = self.tb.model.registers.counters[port]
            self.seen.append((cycle, counters["unexpected"]))


@cocotb.test()
async def early_fail_late_completion(dut):
    """A read fails on its first completion and its second one arrives during the quarantine."""
    ticks = 8
    tb = await new_testbench(dut, timeout_ticks=ticks, tick_prescaler=0)
    period = tb.model.ports[0].tick_period(tb.build)
    device = tb.devices[0]
    device.latency = 60
    device.order = "ready"
    doomed_address = address_in(0, 0x8000)

    # The late half must land after a quarantine timed from the failure would have ended and
    # before the quarantine timed from the original deadline ends.
    tail_delay = (ticks + 4) * period

    def plan(request, serial):
        if request.address == doomed_address:
            return {"kind": "bc_off", "index": 0, "tail_delay": tail_delay}
        return None

    device.fault_plan = plan
    watch = _LateCompletionWatch(tb, 0)
    tb.links[0].rx_listeners.append(watch)

    # Doomed read, two completions at RCB 64
    tb.read(doomed_address, 2, arid=1)
    while not any(piece.ar.addr == doomed_address and piece.tx_cycle >= 0
                  for piece in tb.model.pieces):
        await ClockCycles(dut.clk, 8)
    doomed = next(piece for piece in tb.model.pieces if piece.ar.addr == doomed_address)
    watch.tag = doomed.tag
    watch.byte_count = 64

    # Background reads of 32 bytes cycle the free list, and their Byte Count never matches
    # the late completion's
    done = []

    async def feeder(lane):
        index = 0
        while not done:
            address = address_in(0, 0x100000 + 0x10000 * lane + 0x40 * (index % 1024))
            events = [tb.read(address + 0x40 * k, 1, size=5, arid=2 + lane)
                      for k in range(8)]
            index += 8
            for event in events:
                await event.wait()

    feeders = [cocotb.start_soon(feeder(lane)) for lane in range(8)]
    deadline = doomed.tx_cycle + tail_delay + 2 * period
    while tb.cycle < deadline:
        await ClockCycles(dut.clk, 64)
    done.append(True)
    for task in feeders:
        await task
    await tb.wait_idle(limit=20 * period)

    # Reads after the quarantine can take the tag again
    tracker = tb.model.port_models[0].tracker
    released = tracker.quarantine_latest(doomed)
    if tb.cycle < released:
        await ClockCycles(dut.clk, released - tb.cycle)
    for index in range(2 * tb.build.tags):
        tb.read(address_in(0, 0x200000 + 0x40 * index), 1, size=5, arid=2 + index % 8)
    await tb.wait_idle(limit=20 * period)

    # Early failure
    if not doomed.fail_reason.startswith("byte count"):
        tb.model.error(f"doomed read ended as {doomed.outcome} ({doomed.fail_reason}), "
                       f"expected a Byte Count failure")
    elif doomed.first_r_cycle >= doomed.tx_cycle + (ticks - 1) * period:
        tb.model.error(f"doomed read answered {doomed.first_r_cycle - doomed.tx_cycle} cycles "
                       f"after issue, at its timeout rather than at the failure")

    # Late completion inside the window
    failed = doomed.final_rx_cycle
    earliest = failed + (ticks + 1) * period
    latest = tracker.quarantine_end(doomed)
    if len(watch.seen) != 1:
        tb.model.error(f"{len(watch.seen)} late completions of tag {doomed.tag} seen, 1 expected")
    for cycle, unexpected in watch.seen:
        tb.log.info(f"late completion of tag {doomed.tag} at cycle {cycle}, failure at {failed}, "
                    f"window {earliest} to {latest}")
        if not earliest < cycle < latest:
            tb.model.error(f"late completion at cycle {cycle} outside the window {earliest} "
                           f"to {latest}")
        if unexpected < 1:
            tb.model.error("late completion was not predicted as unexpected")

    # Tag reuse around it
    reused = [piece for piece in tb.model.pieces if piece is not doomed
              and piece.tag == doomed.tag and piece.tx_cycle >= 0]
    background = [piece for piece in tb.model.pieces if piece is not doomed]
    tb.log.info(f"{len(background)} background reads, tag {doomed.tag} reissued "
                f"{len(reused)} times, first at "
                f"{min((piece.tx_cycle for piece in reused), default=None)}, quarantine "
                f"ends between {latest} and {released}")
    if not any(piece.tx_cycle >= latest and piece.outcome == "data" for piece in reused):
        tb.model.error(f"tag {doomed.tag} never answered a read after its quarantine")
    arrival = watch.seen[0][0] if watch.seen else latest
    tags_before = {piece.tag for piece in background if earliest <= piece.tx_cycle < arrival}
    if len(tags_before) < tb.build.tags - 1:
        tb.model.error(f"only {len(tags_before)} tags issued between {earliest} and the late "
                       f"completion, so an early release would go unnoticed")
    for piece in background:
        if piece.outcome != "data" or piece.beats_sent != len(piece.beats):
            tb.model.error(f"background AR {piece.ar.serial} tag {piece.tag} ended as "
                           f"{piece.outcome} ({piece.fail_reason})")
            break

    # Counter read back, then idle gauges after the quarantine
    expected = tb.model.registers.counters[0]["unexpected"]
    if expected != 1:
        tb.model.error(f"model counted {expected} unexpected completions, 1 expected")
    await tb.read_register(counter_register(0, "unexpected"), idle=True)
    await settle_and_check(tb)
