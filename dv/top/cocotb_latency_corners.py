"""Completion-to-R latency where a configuration write or a barrier release meets a commit."""

import cocotb
from cocotb.triggers import ClockCycles

from env.device import CONFIG_READS, CONFIG_WRITES, MEMORY_READS, MSG_ERR_COR, ErrorInjector
from env.events import IRQ_ERR_COR
from env.testbench import build_from_env, ecam_address, port_buses
from model.registers import CELLS, CRS_RETRY, TIMEOUT, port_register

from .common import address_in, new_testbench, settle_and_check, target_line
from .contain_common import hold, resume, wait_for

# Requirements, Targets: final completion beat to the first R beat of a read at its ID's head
BUDGET = 8

# Completions that the device keeps back wait this long unless the test gives them a cycle
NEVER = 1 << 40

# Relaxed Ordering in a completion's attributes
RO = 2

CFG_ID = 0x3C
HELD_ID = 0x21
COMMIT_ID = 0x22
READ_IDS = (0x11, 0x12, 0x13, 0x14)
OTHER_PORT_IDS = (0x15, 0x16, 0x17, 0x18)

# Cycles from the held completion's final beat to the device write's B. A held read reaches
# the front of the held reads only 6 cycles after its final beat, so with the short leads it
# is released on reaching the front rather than by the B.
HELD_LEADS = (40, 4, 3, 2, 1, 0)

# Final beat of the first committing read minus the B of the device write
RELEASE_OFFSETS = range(-3, 7)


class Schedule:
    """Runs actions at chosen cycles from the testbench's clock loop."""

    def __init__(self, tb):
        self.actions = {}
        tb.clock.samplers.append(self.step)

    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def step(self, cycle):
        for action in self.actions.pop(cycle, []):
            action()


class PortWatch:
    """Completions taken per port and tag, DMA master B handshakes, host B handshakes by ID,
    R beats, cycles with RREADY low and cycles in which a port's receive stream offered a beat
    that rx_ready_o refused."""

    def __init__(self, tb):
        self.dut = tb.dut
        self.links = tb.links
        self.completions = {}
        self.dma_b = []
        self.host_b = {}
        self.r_beats = set()
        self.r_stalls = []
        self.rx_refused = {port: set() for port in range(len(tb.links))}
        tb.clock.samplers.insert(0, self.step)
        for link in tb.links:
            link.rx_listeners.append(self)

    def on_rx_done(self, port, tlp, cycle):
        if not getattr(tlp, "injected", False) and hasattr(tlp, "is_completion") \
                and tlp.is_completion():
            self.completions[(port, tlp.tag)] = cycle

    def step(self, cycle):
        dut = self.dut
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
            self.dma_b.append(cycle)
        if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
            self.host_b.setdefault(int(dut.s_axi_bid.value), []).append(cycle)
        if not int(dut.s_axi_rready.value):
            self.r_stalls.append(cycle)
        elif int(dut.s_axi_rvalid.value):
            self.r_beats.add(cycle)
        for port, link in enumerate(self.links):
            if link.rx_valid_now and not int(link.sig["rx_ready"].value):
                self.rx_refused[port].add(cycle)

    def held_before(self, port, cycle):
        """Cycles in a row, up to the given one, in which rx_ready_o refused the port's beat."""
        held = 0
        while cycle - 1 - held in self.rx_refused[port]:
            held += 1
        return held


class HeldCompletions:
    """Every completion of a port's device waits until the test gives it a cycle."""

    def __init__(self, tb, port):
        self.tb = tb
        self.port = port
        self.device = tb.devices[port]
        self.device.order = "fifo"
        self.device.fault_plan = lambda request, serial: {"kind": "hold_tail",
                                                          "latency": NEVER}

    def held(self, match):
        """The held completions of the newest request that match() accepts, or None."""
        tags = [tlp.tag for _, tlp in self.device.requests if match(tlp)]
        if not tags:
            return None
        for stream in self.device.streams:
            if stream.tag == tags[-1] and stream.ready >= NEVER:
                return stream
        return None

    async def wait_held(self, matches, what):
        await wait_for(self.tb, lambda: all(self.held(match) for match in matches), 4000,
                       f"{what} on port {self.port}")
        streams = [self.held(match) for match in matches]
        if not all(streams):
            raise AssertionError(f"{what} never reached the device of port {self.port}")
        return streams

    def release(self, stream, final_cycle, attr=None):
        """Offer a one-beat completion so that its beat is taken in final_cycle. The link
        pulls a TLP in the cycle before its beat is taken."""
        if attr is not None:
            for tlp in stream.tlps:
                tlp.attr = attr
        stream.ready = final_cycle - 1


def memory_read_at(address):
    return lambda tlp: tlp.fmt_type in MEMORY_READS and tlp.address == address


def config_read_at(register):
    return lambda tlp: tlp.fmt_type in CONFIG_READS and tlp.address == register


def config_write_at(register):
    return lambda tlp: tlp.fmt_type in CONFIG_WRITES and tlp.address == register


class DeviceWrite:
    """A device write to host memory whose B the memory holds, so that a completion after it
    on the port waits at its inbound posted barrier until the B."""

    def __init__(self, tb, watch, schedule, port):
        self.tb = tb
        self.watch = watch
        self.schedule = schedule
        self.port = port
        self.channel = tb.memory.write_if.b_channel
        self.injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        self.sent = 0
        self.delay = 0

    async def send(self):
        tb = self.tb
        hold(self.channel)
        issued = tb.dma.issued[self.port]
        answered = len(self.watch.dma_b)
        address = 0xA000 + 0x100 * (self.sent % 64)
        self.sent += 1
        self.injector.memory_write(address, bytes(range(64)),
                                   requester_id=tb.devices[self.port].bus << 8)
        await wait_for(tb, lambda: tb.dma.issued[self.port] > issued, 4000,
                       "AW of the device write on the DMA master")

        # Room for the W beat and for the memory to queue its B
        await ClockCycles(tb.dut.clk, 40)
        if len(self.watch.dma_b) != answered:
            tb.model.error("the memory answered the device write while its B was held")

    async def calibrate(self):
        """Cycles from resuming the memory's B channel to the B handshake, so that later
        releases put the handshake in the cycle they aim at."""
        await self.send()
        start = self.tb.cycle + 8
        self.schedule.at(start, lambda: resume(self.channel))
        handshake = await self.answered()
        self.delay = 0 if handshake is None else handshake - start
        self.tb.log.info(f"device write B {self.delay} cycles after its channel resumes")

    def release_at(self, cycle):
        """B handshake of the device write in the given cycle."""
        self.schedule.at(cycle - self.delay, lambda: resume(self.channel))

    async def around_release(self, held_gate, held, lead, read_gate, reads, offset):
        """Send the device write, then place the held completion lead cycles before its B
        and the reads' completions, with RO, one per cycle from offset cycles after it."""
        await self.send()
        start = self.tb.cycle + 16 + max(HELD_LEADS)
        self.release_at(start)
        held_gate.release(held, start - lead)
        for index, stream in enumerate(reads):
            read_gate.release(stream, start + offset + index, attr=RO)

    async def answered(self):
        """Cycle of the device write's B handshake."""
        await wait_for(self.tb, lambda: len(self.watch.dma_b) >= self.sent, 4000,
                       "B of the device write")
        return self.watch.dma_b[-1] if len(self.watch.dma_b) >= self.sent else None


class Budget:
    """Latency of each read at the ports, against the requirement's figure."""

    def __init__(self, tb, watch, name):
        self.tb = tb
        self.watch = watch
        self.name = name
        self.latencies = []
        self.behind = []
        self.alignment = []

    def piece(self, address):
        pieces = [piece for piece in self.tb.model.pieces
                  if piece.kind == "mem" and piece.ar.addr == address]
        return pieces[-1] if pieces else None

    def check(self, address, case, behind_release=False):
        """A one-beat read that heads its ID and passes its barrier on arrival. With
        behind_release the read may come later than the budget where R carries beats ahead of
        it, as a released read's beat, from its eighth cycle until its first beat."""
        tb = self.tb
        piece = self.piece(address)
        if piece is None or piece.final_rx_cycle < 0 or piece.first_r_cycle < 0:
            tb.model.error(f"{case}: read at {address:#x} has no final completion or no R beat")
            return None
        final, first = piece.final_rx_cycle, piece.first_r_cycle
        if any(final <= cycle <= first for cycle in self.watch.r_stalls):
            tb.model.error(f"{case}: RREADY low between cycles {final} and {first}, so R was "
                           f"not free for the read at {address:#x}")
        latency = first - final
        idle = [cycle for cycle in range(final + BUDGET, first)
                if cycle not in self.watch.r_beats]
        if latency <= BUDGET:
            self.latencies.append(latency)
        elif behind_release and not idle:
            self.behind.append(latency)
        else:
            where = f", R idle in cycle {idle[0]}" if idle else ""
            tb.model.error(f"{case}: read ID {piece.ar.id:#x} at {address:#x} has its final "
                           f"completion beat in cycle {final} and its first R beat in cycle "
                           f"{first}, {latency} cycles against {BUDGET}{where}")
            self.latencies.append(latency)
        return piece

    def expect_alignment(self, aimed, what):
        """Each trial must land where it was aimed, or the sweep has missed cycles."""
        if self.alignment != list(aimed):
            missed = [(want, seen) for want, seen in zip(aimed, self.alignment) if want != seen]
            self.tb.model.error(f"{self.name}: {what} missed in {len(missed)} trials, first "
                                f"aimed at {missed[0][0] if missed else None} and measured "
                                f"{missed[0][1] if missed else None}")

    def report(self):
        worst = max(self.latencies) if self.latencies else None
        value = f"{worst} cycles worst over {len(self.latencies)} reads"
        if self.behind:
            value += (f", and {len(self.behind)} reads behind a released read's beat took up "
                      f"to {max(self.behind)}")
        target_line(self.tb, self.name, value, f"<= {BUDGET}")
        if worst is None:
            self.tb.model.error(f"{self.name}: no read was measured")


def check_data(tb, port, address, event, case):
    """R data of a one-beat read against the device's memory."""
    device = tb.devices[port]
    expect = bytes(device.read_byte(address + index) for index in range(tb.build.beat_bytes))
    data = bytes(event.data.data)
    if data != expect or int(event.data.resp) != 0:
        tb.model.error(f"{case}: read at {address:#x} returned RRESP {int(event.data.resp)} "
                       f"and {'its own' if data == expect else 'other'} data")


def check_order(tb, pieces, case):
    """Reads that pass their barriers on arrival reach R in the order they completed."""
    done = sorted(pieces, key=lambda piece: piece.final_rx_cycle)
    sent = sorted(pieces, key=lambda piece: piece.first_r_cycle)
    if done != sent:
        tb.model.error(f"{case}: R order {[hex(piece.ar.id) for piece in sent]}, completion "
                       f"order {[hex(piece.ar.id) for piece in done]}")


ANSWER_CYCLES = 6000


async def _answered(tb, events, handles, what, limit=ANSWER_CYCLES):
    await wait_for(tb, lambda: all(event.is_set() for event in events)
                   and all(handle.done.is_set() for handle in handles), limit,
                   f"answers to the {what}")
    await ClockCycles(tb.dut.clk, 16)


async def _corner_testbench(dut):
    tb = await new_testbench(dut)
    watch = PortWatch(tb)
    schedule = Schedule(tb)
    gates = [HeldCompletions(tb, port) for port in range(min(2, tb.build.ports))]
    return tb, watch, schedule, gates


def _release_sweep(reads):
    """(lead, offset) pairs in which the held completion and the reads' completions, one per
    cycle on one port, do not need the receive stream in the same cycle."""
    return [(lead, offset) for lead in HELD_LEADS for offset in RELEASE_OFFSETS
            if not offset <= -lead < offset + reads]


async def _cfg_trial(tb, watch, budget, gates, trial, gap=None, lead=None, offset=None,
                     barrier=None):
    """A configuration write on port 0 and one-beat reads of other IDs. With a gap, the
    write's completion passes its barrier on arrival and the reads' final beats follow it
    from gap cycles later, on port 1 for a gap of 0. With a barrier, the write's completion
    comes lead cycles before the B of a held device write, and the reads' completions carry
    RO and follow the B from offset cycles later. Returns the alignment measured at the
    ports."""
    write_port = 0
    read_port = 1 if gap == 0 else 0
    ids = OTHER_PORT_IDS if gap == 0 else READ_IDS
    beat = tb.build.beat_bytes
    register = 0x100 + 4 * (trial % 512)
    addresses = [address_in(read_port, 0x10000 * (trial + 1) + 2 * beat * index)
                 for index in range(len(ids))]
    handle = tb.writer.write(ecam_address(port_buses(write_port)[0], 0, 0, register), 1,
                             awid=CFG_ID, size=2)
    events = [tb.read(address, 1, arid=arid) for address, arid in zip(addresses, ids)]
    write_gate, read_gate = gates[write_port], gates[read_port]
    [cfg] = await write_gate.wait_held([config_write_at(register)], "CfgWr")
    reads = await read_gate.wait_held([memory_read_at(address) for address in addresses],
                                      "MRds")
    if barrier is None:
        start = tb.cycle + 16
        write_gate.release(cfg, start)
        for index, stream in enumerate(reads):
            read_gate.release(stream, start + gap + index)
        case = f"trial {trial}, reads from {gap} cycles after the configuration completion"
    else:
        await barrier.around_release(write_gate, cfg, lead, read_gate, reads, offset)
        case = (f"trial {trial}, configuration completion {lead} cycles before the device "
                f"write's B and reads from {offset} cycles after it")
    await _answered(tb, events, [handle], "configuration write and its reads")

    pieces = [budget.check(address, case) for address in addresses]
    for address, event in zip(addresses, events):
        check_data(tb, read_port, address, event, case)
    completion = watch.completions.get((write_port, cfg.tag))
    if None in pieces or completion is None:
        return None
    check_order(tb, pieces, case)
    first = pieces[0].final_rx_cycle
    if barrier is None:
        return first - completion
    released = await barrier.answered()
    answers = watch.host_b.get(CFG_ID, [])
    if released is None or not answers or answers[-1] <= released:
        tb.model.error(f"{case}: B of the configuration write in cycle "
                       f"{answers[-1] if answers else None}, not after the device write's B in "
                       f"cycle {released}")
        return None
    return (released - completion, first - released)


@cocotb.test()
async def cfg_write_beside_one_beat_reads(dut):
    """A configuration write's completion just ahead of one-beat reads of other IDs that
    complete in the next cycles, and the write released from its barrier among them. The write
    takes no R beat, so every read keeps the budget."""
    tb, watch, schedule, gates = await _corner_testbench(dut)
    name = "cfg_write_beside_one_beat_reads"
    budget = Budget(tb, watch, name)
    trial = 0
    gaps = [0, 1, 2, 3, 4] if tb.build.ports > 1 else [1, 2, 3, 4]
    for gap in gaps:
        budget.alignment.append(await _cfg_trial(tb, watch, budget, gates, trial, gap=gap))
        trial += 1
    budget.expect_alignment(gaps, "gap from the configuration completion to the first read")

    budget.alignment = []
    barrier = DeviceWrite(tb, watch, schedule, 0)
    await barrier.calibrate()
    sweep = _release_sweep(len(READ_IDS))
    for lead, offset in sweep:
        budget.alignment.append(await _cfg_trial(tb, watch, budget, gates, trial, lead=lead,
                                                 offset=offset, barrier=barrier))
        trial += 1
    budget.expect_alignment(sweep, "configuration completion and reads around the device "
                            "write's B")
    budget.report()
    await settle_and_check(tb)


async def _barrier_trial(tb, watch, budget, gate, barrier, trial, lead, offset, reads):
    """A one-beat read held at the barrier of a device write, its completion lead cycles
    before the write's B, and one-beat reads of other IDs whose completions carry RO and follow
    the B from offset cycles later. Returns the alignment measured at the ports."""
    port = gate.port
    beat = tb.build.beat_bytes
    ids = [COMMIT_ID] if reads == 1 else READ_IDS[:reads]
    held_address = address_in(port, 0x10000 * (trial + 1))
    addresses = [held_address + 2 * beat * (index + 1) for index in range(reads)]
    held_event = tb.read(held_address, 1, arid=HELD_ID)
    events = [tb.read(address, 1, arid=arid) for address, arid in zip(addresses, ids)]
    [held] = await gate.wait_held([memory_read_at(held_address)], "MRd of the held read")
    streams = await gate.wait_held([memory_read_at(address) for address in addresses], "MRds")
    await barrier.around_release(gate, held, lead, gate, streams, offset)
    case = (f"trial {trial}, held read {lead} cycles before the device write's B and reads "
            f"from {offset} cycles after it")
    await _answered(tb, [held_event] + events, [], "held read and the reads beside it")

    # A lone read gets no allowance. It goes ahead of a read released in its commit cycle,
    # and a read released earlier has left R before the lone read's eighth cycle.
    pieces = [budget.check(address, case, behind_release=reads > 1) for address in addresses]
    check_data(tb, port, held_address, held_event, case)
    for address, event in zip(addresses, events):
        check_data(tb, port, address, event, case)
    released = await barrier.answered()
    held_piece = budget.piece(held_address)
    if released is None or held_piece is None or held_piece.first_r_cycle <= released:
        tb.model.error(f"{case}: first R beat of the held read in cycle "
                       f"{held_piece.first_r_cycle if held_piece else None}, not after the "
                       f"device write's B in cycle {released}")
        return None
    if None in pieces:
        return None
    check_order(tb, pieces, case)
    latencies = [piece.first_r_cycle - piece.final_rx_cycle for piece in pieces]
    tb.log.info(f"{case}: latencies {latencies}, held read's R beat in cycle "
                f"{held_piece.first_r_cycle}, B in cycle {released}")
    return (released - held_piece.final_rx_cycle, pieces[0].final_rx_cycle - released)


@cocotb.test()
async def barrier_release_beside_commit(dut):
    """A one-beat read held at the barrier of a device write is released by the write's B, or
    on reaching the barrier queue's output, close to the commit of a one-beat read of another
    ID whose completion carries RO. The committing read keeps the budget, and the held read
    returns only after the B. Then the same with a stream of reads that commit in every cycle
    around the release, where reads behind the released read's beat may start later but R
    never idles while one of them is overdue."""
    tb, watch, schedule, gates = await _corner_testbench(dut)
    budget = Budget(tb, watch, "barrier_release_beside_commit")
    barrier = DeviceWrite(tb, watch, schedule, 0)
    await barrier.calibrate()
    trial = 0
    for reads in (1, len(READ_IDS)):
        sweep = _release_sweep(reads)
        budget.alignment = []
        for lead, offset in sweep:
            budget.alignment.append(await _barrier_trial(tb, watch, budget, gates[0], barrier,
                                                         trial, lead, offset, reads))
            trial += 1
        budget.expect_alignment(sweep, f"held read and {reads} reads around the device "
                                f"write's B")
    budget.report()
    await settle_and_check(tb)


class PostedWatch:
    """Cycle in which the last beat of each injected posted TLP of a port was received."""

    def __init__(self, tb, port):
        self.port = port
        self.cycles = {}
        tb.links[port].rx_listeners.append(self)

    def on_rx_done(self, port, tlp, cycle):
        # Keyed by the TLP itself, which keeps it alive. A new TLP can take the memory of a
        # freed one, so a key of id(tlp) may find the cycle of an earlier TLP.
        if port == self.port and getattr(tlp, "injected", False):
            self.cycles[tlp] = cycle


def completion_beats(tb, stream):
    lanes = tb.build.data_bits // 32
    payload = (len(stream.tlps[0].data) + 3) // 4 if stream.tlps[0].has_data() else 0
    return max(1, -(-payload // lanes))


# Cycles that host memory holds AWREADY low, so that a device write after the completion is
# still waiting for its AW long after the read's budget
AW_HOLD = 600


@cocotb.test()
async def posted_right_after_completion(dut):
    """A 64-byte host read whose completion is received in cycle t, and a one-beat device
    write received in cycle t+1, t+2 or t+3 while host memory holds AWREADY low, or an ERR_COR
    message in t+1 or t+2. Only a posted request received before the completion may hold the
    read, so each read's first R beat must come within the budget."""
    tb, watch, schedule, gates = await _corner_testbench(dut)
    budget = Budget(tb, watch, "posted_right_after_completion")
    port = 0
    gate = gates[port]
    posted = PostedWatch(tb, port)
    aw = tb.memory.write_if.aw_channel
    injector = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
    requester = tb.devices[port].bus << 8
    beats = max(1, 64 // tb.build.beat_bytes)
    trials = [("write", 1), ("write", 2), ("write", 3), ("message", 1), ("message", 2)]
    sent = []

    def messages():
        return sum(1 for item in sent if item.kind == "message")

    def send(kind, index):
        if kind == "write":
            sent.append(injector.memory_write(0xA000 + 0x100 * index,
                                              bytes(range(tb.build.beat_bytes)),
                                              requester_id=requester))
        else:
            sent.append(injector.message(MSG_ERR_COR, requester_id=requester))

    for index, (kind, gap) in enumerate(trials):
        address = address_in(port, 0x10000 * (index + 1))
        case = f"trial {index}, {kind} received {gap} cycles after the read's completion"
        hold(aw)
        handles = [len(watch.dma_b)]
        event = tb.read(address, beats, arid=1)
        [stream] = await gate.wait_held([memory_read_at(address)], "MRd of the host read")
        final = tb.cycle + 16
        gate.release(stream, final - completion_beats(tb, stream) + 1)

        # The link offers an injected beat in the cycle after it is queued
        schedule.at(final + gap - 2, lambda kind=kind, index=index: send(kind, index))
        schedule.at(final + AW_HOLD, lambda: resume(aw))
        await wait_for(tb, lambda: event.is_set(), AW_HOLD + 2000, f"answer to {case}")
        await wait_for(tb, lambda: len(watch.dma_b) > handles[0] or kind != "write",
                       AW_HOLD + 2000, f"B of the device write of {case}")

        # A message retires with its record, so the next trial starts with nothing posted
        # waiting
        await wait_for(tb, lambda: len(tb.irq.of_kind(IRQ_ERR_COR)) == messages(),
                       AW_HOLD + 2000, f"ERR_COR record of {case}")
        await ClockCycles(dut.clk, 16)

        piece = budget.check(address, case)
        received = posted.cycles.get(sent[-1]) if sent else None
        completion = watch.completions.get((port, stream.tag))
        budget.alignment.append(None if received is None or completion is None
                                else received - completion)
        if piece is not None and completion != piece.final_rx_cycle:
            tb.model.error(f"{case}: completion seen in cycle {completion}, model has "
                           f"{piece.final_rx_cycle}")
        if int(event.data.resp) != 0 or len(bytes(event.data.data)) != 64:
            tb.model.error(f"{case}: RRESP {int(event.data.resp)}, "
                           f"{len(bytes(event.data.data))} bytes")
    budget.expect_alignment([gap for _, gap in trials], "posted request after the completion")
    budget.report()
    await settle_and_check(tb)


@cocotb.test()
async def two_cell_completion_then_read(dut):
    """Read A of ID 1 waits behind read Y of the same ID, and its one CplD covers the end of
    one 64-byte cell and the start of the next in one receive beat. Read B of ID 2, a 64-byte
    read, completes in the cycle after A's final beat, heads its ID and finds R free, so its
    first R beat must come within the budget."""
    tb, watch, schedule, gates = await _corner_testbench(dut)
    budget = Budget(tb, watch, "two_cell_completion_then_read")
    port = 0
    gate = gates[port]
    tb.devices[port].split = "whole"
    beat = tb.build.beat_bytes
    b_beats = max(1, 64 // beat)

    # A as (offset in its cell pair, AXI size, beats): 8 DWs at 0x30 as two 16-byte beats,
    # then 5, 10 and 14 DWs across the same cell boundary
    shapes = [(0x30, 4, 2), (0x3C, 2, 5), (0x28, 2, 10), (0x34, 2, 14)]
    for index, (offset, size, beats) in enumerate(shapes):
        base = address_in(port, 0x10000 * (index + 1))
        y_address, a_address, b_address = base, base + 0x100 + offset, base + 0x200
        case = (f"trial {index}, A of {beats << size} bytes at offset {offset:#x} and B "
                f"completing right after it")
        events = [tb.read(y_address, 1, arid=1),
                  tb.read(a_address, beats, size=size, arid=1),
                  tb.read(b_address, b_beats, arid=2)]
        held = await gate.wait_held([memory_read_at(y_address), memory_read_at(a_address),
                                     memory_read_at(b_address)], "MRds of Y, A and B")
        y_stream, a_stream, b_stream = held
        if len(a_stream.tlps) != 1:
            raise AssertionError(f"{case}: A is answered by {len(a_stream.tlps)} completions, "
                                 f"one expected")
        a_first = tb.cycle + 16
        a_final = a_first + completion_beats(tb, a_stream) - 1
        gate.release(a_stream, a_first)
        gate.release(b_stream, a_final + 1)
        gate.release(y_stream, a_final + 200)
        await _answered(tb, events, [], "reads Y, A and B")

        budget.check(b_address, case)
        done_a = watch.completions.get((port, a_stream.tag))
        done_b = watch.completions.get((port, b_stream.tag))
        budget.alignment.append(None if done_a is None or done_b is None
                                else (done_a - a_final, done_b - done_a))
    budget.expect_alignment([(0, b_beats)] * len(shapes), "B's completion right after A's")
    budget.report()
    await settle_and_check(tb)


class ReceivedPosted:
    """Cycle in which each injected posted TLP's last beat is taken on a port."""

    def __init__(self, tb):
        self.cycles = {}
        for link in tb.links:
            link.rx_listeners.append(self)

    def on_rx_done(self, port, tlp, cycle):
        # Keyed by the TLP itself, as in PostedWatch
        if getattr(tlp, "injected", False) and tlp.kind in ("dma", "message"):
            self.cycles[tlp] = cycle


# Posted TLPs that arrive after a completion: a one-beat device write whose B host memory
# holds, and an ERR_COR message
POSTED_KINDS = ("write", "message")
POSTED_GAPS = (1, 2, 3, 4)
WRITE_HELD_CYCLES = 600
POSTED_READ_ID = 0x5


@cocotb.test()
async def posted_after_completion(dut):
    """A posted request received one to four cycles after the only completion of a one-beat
    read does not hold the read, because a completion waits only for the posted requests
    received before it. Host memory holds the device write's B for 600 cycles."""
    tb, watch, schedule, gates = await _corner_testbench(dut)
    name = "posted_after_completion"
    budget = Budget(tb, watch, name)
    received = ReceivedPosted(tb)
    port = 0
    gate = gates[port]
    barrier = DeviceWrite(tb, watch, schedule, port)
    channel = barrier.channel
    requester = tb.devices[port].bus << 8

    def inject(kind, sent):
        if kind == "write":
            barrier.sent += 1
            sent["tlp"] = barrier.injector.memory_write(0xA000 + 0x100 * (barrier.sent % 64),
                                                        bytes(range(tb.build.beat_bytes)),
                                                        requester_id=requester)
        else:
            sent["tlp"] = barrier.injector.message(MSG_ERR_COR, requester_id=requester)

    async def arrival(sent, what):
        await wait_for(tb, lambda: sent.get("tlp") in received.cycles, 400, what)
        return received.cycles.get(sent.get("tlp"))

    # Cycles from queueing each kind on the link to its last beat being taken
    lead = {}
    for kind in POSTED_KINDS:
        sent = {}
        queued = tb.cycle + 8
        schedule.at(queued, lambda kind=kind, sent=sent: inject(kind, sent))
        seen = await arrival(sent, f"the {kind} on its own")
        lead[kind] = 0 if seen is None else seen - queued
        if kind == "write":
            await barrier.answered()
        await ClockCycles(tb.dut.clk, 32)
    tb.log.info(f"posted requests received {lead} cycles after they are queued")

    aimed = []
    trial = 0
    for kind in POSTED_KINDS:
        for gap in POSTED_GAPS:
            address = address_in(port, 0x10000 * (trial + 1))
            event = tb.read(address, 1, arid=POSTED_READ_ID)
            [stream] = await gate.wait_held([memory_read_at(address)], "MRd of the read")
            if kind == "write":
                hold(channel)
            start = tb.cycle + 16
            gate.release(stream, start)
            sent = {}
            schedule.at(start + gap - lead[kind], lambda kind=kind, sent=sent: inject(kind, sent))
            if kind == "write":
                schedule.at(start + WRITE_HELD_CYCLES, lambda: resume(channel))
            case = f"trial {trial}, {kind} received {gap} cycles after the completion"
            await wait_for(tb, lambda: event.is_set(), 4000, f"R of the read ({case})")
            piece = budget.check(address, case)
            if event.is_set():
                check_data(tb, port, address, event, case)
            completion = watch.completions.get((port, stream.tag))
            seen = await arrival(sent, case)
            aimed.append(gap)
            budget.alignment.append(None if completion is None or seen is None
                                    else seen - completion)
            tb.log.info(f"{case}: completion in cycle {completion}, {kind} in cycle {seen}")
            if kind == "write":
                await barrier.answered()
                if piece is not None and watch.dma_b and piece.first_r_cycle >= watch.dma_b[-1]:
                    tb.model.error(f"{case}: first R beat in cycle {piece.first_r_cycle}, "
                                   f"not before the device write's B in cycle "
                                   f"{watch.dma_b[-1]}")
            await ClockCycles(tb.dut.clk, 32)
            trial += 1
    budget.expect_alignment(aimed, "posted request after the completion")
    budget.report()
    await settle_and_check(tb)


# Reads of ID 1 whose one completion spills over into a second cell row of its own (start
# offset in the cell, beats and AXI size), each behind a held read of ID 1
SPILL_READS = ((0x30, 2, 4), (0x3C, 2, 4), (0x10, 2, 4), (0x18, 3, 3), (0x24, 11, 2))
SPILL_ID = 0x1
BEHIND_ID = 0x2


@cocotb.test()
async def spill_beside_one_beat_read(dut):
    """A completion whose last row spills into a second cell row, behind a held read of its
    ID, followed in the next cycle by the beat of a one-beat read of another ID. The one-beat
    read heads its ID and keeps the budget."""
    tb, watch, schedule, gates = await _corner_testbench(dut)
    name = "spill_beside_one_beat_read"
    budget = Budget(tb, watch, name)
    port = 0
    gate = gates[port]
    tb.devices[port].split = "whole"
    beat = tb.build.beat_bytes
    for trial, (offset, beats, size) in enumerate(SPILL_READS):
        base = address_in(port, 0x10000 * (trial + 1))
        held_address = base
        spill_address = base + 0x1000 + offset
        one_beat_address = base + 0x2000
        held_event = tb.read(held_address, 1, arid=SPILL_ID)
        spill_event = tb.read(spill_address, beats, size=size, arid=SPILL_ID)
        one_beat_event = tb.read(one_beat_address, 1, arid=BEHIND_ID)
        held, spill, one_beat = await gate.wait_held(
            [memory_read_at(held_address), memory_read_at(spill_address),
             memory_read_at(one_beat_address)], "MRds")
        if len(spill.tlps) != 1 or len(one_beat.tlps) != 1:
            tb.model.error(f"trial {trial}: the device split a read into "
                           f"{len(spill.tlps)} and {len(one_beat.tlps)} completions")
        start = tb.cycle + 16
        gate.release(spill, start)
        gate.release(one_beat, start + 1)
        case = (f"trial {trial}, {beats} beats of {1 << size} bytes at cell offset "
                f"{offset:#x} on a {beat}-byte path")
        await wait_for(tb, lambda: one_beat_event.is_set(), 4000, f"R of the read ({case})")
        gate.release(held, tb.cycle + 4)
        await _answered(tb, [held_event, spill_event, one_beat_event], [], "reads")
        budget.check(one_beat_address, case)
        check_data(tb, port, one_beat_address, one_beat_event, case)
        check_data(tb, port, held_address, held_event, case)
        first = watch.completions.get((port, spill.tag))
        second = watch.completions.get((port, one_beat.tag))
        budget.alignment.append(None if first is None or second is None else second - first)
    budget.expect_alignment([1] * len(SPILL_READS), "one-beat read's completion after the spill")
    budget.report()
    await settle_and_check(tb)


# Timeout of the read that expires beside another read's completion, in ticks of the shortest
# length
EXPIRY_TICKS = 3
EXPIRY_HEAD_ID = 0x1
EXPIRY_READ_ID = 0x3

# Beat of the read at the engine's input, in cycles after the expiry's slot there, for each
# aimed trial. The first trial only calibrates the aim, far from the slot.
EXPIRY_OFFSETS = (-2, -1, 0, 1, 2, 0)
CALIBRATION_OFFSET = 40

# The open read ahead of the expiring one times out later and is answered this many cycles
# after the expiry's slot
HEAD_TICKS = 8
HEAD_ANSWER = 10


class ExpiryWatch:
    """The timer wheel's hand and tick, the tick of every issue, and the reassembly engine's
    event slots and completion input of one port. They are read inside the port only to aim a
    completion at an expiry's slot and to show that it landed there."""

    def __init__(self, tb, port):
        unit = tb.dut.u_dut.gen_port[port].u_port
        wheel = unit.u_tag_tracker.u_timer_wheel
        rmw = unit.u_cpl_reasm.u_rmw
        self.tags = tb.build.tags
        self.hand = wheel.hand_q
        self.tick = wheel.tick_q
        self.issue_valid = wheel.issue_valid_i
        self.issue_tag = wheel.issue_tag_i
        self.event = (rmw.s1_valid_q, rmw.s1_event_q, rmw.s1_tag_q)
        self.cpl_valid = rmw.cpl_valid_i
        self.last = None
        self.tick_changes = []
        self.issue_ticks = {}
        self.slots = {}
        self.inputs = []
        self.offered_q = None
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        hand, tick = int(self.hand.value), int(self.tick.value)
        if self.last is not None and tick != self.last[2]:
            self.tick_changes.append((cycle, tick))
        self.last = (cycle, hand, tick)
        if int(self.issue_valid.value):
            self.issue_ticks[int(self.issue_tag.value)] = tick
        valid, is_event, tag = (int(signal.value) for signal in self.event)
        if valid and is_event:
            self.slots.setdefault(tag, []).append(cycle - 1)

        # First cycle of every completion offer at the engine's input
        if int(self.cpl_valid.value):
            if self.offered_q != cycle - 1:
                self.inputs.append(cycle)
            self.offered_q = cycle

    def period(self):
        cycles = [cycle for cycle, _ in self.tick_changes[-3:]]
        return cycles[-1] - cycles[-2] if len(cycles) >= 2 else None

    def predict_slot(self, tag, deadline):
        """Slot of the tag's expiry: the hand reads the deadline when it points at the tag,
        compares it with the tick in the next cycle and queues the expiry in the one after, and
        the engine holds it a cycle before the slot. The hand moves one tag a cycle."""
        changes = [cycle for cycle, tick in self.tick_changes if tick == deadline - 1]
        period = self.period()
        if not changes or period is None:
            return None
        reached = changes[-1] + period
        cycle, hand, _ = self.last
        visit = reached - 1
        visit += (tag - hand - (visit - cycle)) % self.tags
        return visit + 4


@cocotb.test()
async def expiry_beside_one_beat_read(dut):
    """A read whose completion never comes expires while the only completion of a one-beat read
    of another ID reaches the reassembly engine. The expiring read waits behind an open read of
    its ID, issued with a longer timeout and answered after the expiry, so its error beat does
    not take R. The one-beat read heads its ID with no barrier to wait for, so its first R beat
    must come within the budget whichever cycle the expiry could first take the engine's input
    slot."""
    tb = await new_testbench(dut, timeout_ticks=EXPIRY_TICKS, tick_prescaler=0)
    watch = PortWatch(tb)
    budget = Budget(tb, watch, "expiry_beside_one_beat_read")
    port = 0
    gate = HeldCompletions(tb, port)
    wheel = ExpiryWatch(tb, port)
    delay = None
    aimed = []
    for trial, offset in enumerate((CALIBRATION_OFFSET, *EXPIRY_OFFSETS)):
        base = address_in(port, 0x10000 * (trial + 1))
        head_address, expired_address, read_address = base, base + 0x100, base + 0x200
        await tb.configure(timeout_ticks=HEAD_TICKS, tick_prescaler=0)
        head_event = tb.read(head_address, 1, arid=EXPIRY_HEAD_ID)
        [head] = await gate.wait_held([memory_read_at(head_address)], "MRd of the head")
        await tb.configure(timeout_ticks=EXPIRY_TICKS, tick_prescaler=0)
        expired_event = tb.read(expired_address, 1, arid=EXPIRY_HEAD_ID)
        [expired] = await gate.wait_held([memory_read_at(expired_address)],
                                         "MRd of the expiring read")

        # The one-beat read issues a tick or more later, so it expires later
        await ClockCycles(dut.clk, (wheel.period() or 2 * tb.build.tags) + 8)
        event = tb.read(read_address, 1, arid=EXPIRY_READ_ID)
        [stream] = await gate.wait_held([memory_read_at(read_address)], "MRd of the read")
        deadline = (wheel.issue_ticks[expired.tag] + EXPIRY_TICKS) & 0xFFFF
        await wait_for(tb, lambda: any(tick == deadline - 1 for _, tick in wheel.tick_changes),
                       8 * EXPIRY_TICKS * tb.build.tags, "the tick before the deadline")
        slot = wheel.predict_slot(expired.tag, deadline)
        if slot is None or slot - tb.cycle < 8:
            raise AssertionError(f"trial {trial}: no aim for the expiry of tag {expired.tag}")

        # The receive stream's beat reaches the engine's input one register later
        gate.release(stream, slot + offset - (1 if delay is None else delay))
        gate.release(head, slot + HEAD_ANSWER)
        case = f"trial {trial}, read's beat {offset:+d} cycles from the expiry's slot"
        await wait_for(tb, lambda: all(e.is_set() for e in (head_event, expired_event, event)),
                       4000, f"answers of {case}")
        gate.device.streams.remove(expired)
        await ClockCycles(dut.clk, 16)

        slots = wheel.slots.get(expired.tag, [])
        received = watch.completions.get((port, stream.tag))
        seen = [cycle for cycle in wheel.inputs if received is not None and cycle > received]
        if not slots or not seen:
            tb.model.error(f"{case}: expiry slot {slots}, completion input {seen}")
            continue
        if delay is None:
            delay = seen[0] - received
            if slots[-1] != slot:
                tb.model.error(f"calibration: expiry slot in cycle {slots[-1]}, aimed at {slot}")
            tb.log.info(f"expiry slot {slots[-1]}, aimed at {slot}; completion at the engine "
                        f"{delay} cycles after the receive stream")
            continue
        budget.check(read_address, case)
        check_data(tb, port, read_address, event, case)
        aimed.append(offset)
        # The beat is placed against the cycle in which the expiry could first take the slot,
        # which the calibration trial confirmed. The gap that the parser leaves for the expiry
        # can hold the beat on the receive stream, and the aim counts from its offer.
        budget.alignment.append(seen[0] - slot - watch.held_before(port, received))
        tb.log.info(f"{case}: expiry slot {slots[-1]}, aimed at {slot}, beat at the engine "
                    f"{seen[0]}, received {received}")
    budget.expect_alignment(aimed, "read's completion beside the expiry")
    budget.report()
    await settle_and_check(tb)


# A spilled row with the buffer nearly full
FULL_FREE_CELLS = 8
FULL_FILL_BYTES = 4096
FULL_FILL_LATENCY = 100
FULL_PAIR_LATENCY = 200
FULL_TIMEOUT_CYCLES = 60000
FULL_GAPS = (0, 1, 2)
FULL_SPILL_OFFSET = 0x30
FULL_Y_ID = 0x1
FULL_B_ID = 0x2
CELL_BYTES = 64


def _plan_by_address(plans):
    """Device fault plan that sets the latency of the requests at the given addresses."""
    def plan(request, serial):
        latency = plans.get(request.address) if request.fmt_type in MEMORY_READS else None
        return None if latency is None else {"kind": "hold_tail", "latency": latency}
    return plan


async def _full_buffer_testbench(dut):
    # A piece keeps its tag until its cells drain, so with TEN_BIT_TAGS clear a build of 256 KiB
    # and 1024 tags holds at most 256 pieces of 1 KiB, Y's among them, and the fill never gets
    # within eight cells of full. Builds of more than 256 tags therefore set TEN_BIT_TAGS here.
    build = build_from_env()
    period = 2 * build.tags
    return await new_testbench(dut, mrrs=4096, timeout_ticks=FULL_TIMEOUT_CYCLES // period,
                               tick_prescaler=0, ten_bit_tags=build.tags > 256)


def _drain_limit(tb):
    # Y's answer sends the whole buffer out on R, 8192 beats on a 256-bit build of 256 KiB, so
    # the wait allows twice the buffer's beats where that is longer than the usual limit.
    return max(ANSWER_CYCLES, 2 * tb.build.cells * CELL_BYTES // tb.build.beat_bytes)


@cocotb.test()
async def spill_beside_read_buffer_nearly_full(dut):
    """Read S of ID 1, two 16-byte beats at offset 0x30, waits behind an open read Y of ID 1
    with only eight cells of the buffer free, and its one completion spills into a second
    cell. One-beat read B of ID 2 follows 0 to 2 cycles later, both are answered 200 cycles
    after their MRds, so B's completion follows S's on the receive stream. B heads its ID and
    finds R free, so its first R beat must come within the budget. Y is answered once B has
    returned, and the buffer drains before the next trial."""
    tb = await _full_buffer_testbench(dut)
    watch = PortWatch(tb)
    name = "spill_beside_read_buffer_nearly_full"
    budget = Budget(tb, watch, name)
    port = 0
    device = tb.devices[port]
    device.split = "whole"
    device.order = "fifo"
    device.latency = FULL_FILL_LATENCY
    device.jitter = 0
    beat = tb.build.beat_bytes
    fill_bytes = (tb.build.cells - FULL_FREE_CELLS - 1) * CELL_BYTES
    pairs = []
    for trial, gap in enumerate(FULL_GAPS):
        base = address_in(port, 0x1000000 * (trial + 1))
        y_address = base
        s_address = base + 0x800000 + FULL_SPILL_OFFSET
        b_address = base + 0x900000
        fills = [(base + 0x10000 + offset, min(FULL_FILL_BYTES, fill_bytes - offset))
                 for offset in range(0, fill_bytes, FULL_FILL_BYTES)]
        device.fault_plan = _plan_by_address({y_address: NEVER, s_address: FULL_PAIR_LATENCY,
                                              b_address: FULL_PAIR_LATENCY})
        case = f"trial {trial}, B issued {gap} cycles after S"

        # Y, then the reads that fill the buffer behind it
        y_event = tb.read(y_address, 1, arid=FULL_Y_ID)
        events = [tb.read(address, length // beat, arid=FULL_Y_ID) for address, length in fills]
        addresses = {address for address, _ in fills}

        def filled():
            pieces = [piece for piece in tb.model.pieces if piece.ar.addr in addresses]
            return (len({piece.ar.serial for piece in pieces}) == len(fills)
                    and all(piece.final_rx_cycle >= 0 for piece in pieces))
        await wait_for(tb, filled, 20000, f"completions of the reads that fill the buffer "
                       f"({case})")
        cells, _ = await tb.apb.read(port_register(port, CELLS))
        tb.log.info(f"{case}: CELLS {cells & 0x1FFF} free, {(cells >> 16) & 0x1FFF} reserved "
                    f"before S")

        # S and B, B's completion right behind S's
        s_event = tb.read(s_address, 2, size=4, arid=FULL_Y_ID)
        if gap:
            await ClockCycles(dut.clk, gap)
        b_event = tb.read(b_address, 1, arid=FULL_B_ID)
        await wait_for(tb, lambda: b_event.is_set(), 4000, f"R of B ({case})")
        for stream in device.streams:
            if stream.ready >= NEVER:
                stream.ready = tb.cycle + 4
        await _answered(tb, [y_event, s_event, b_event] + events, [], f"reads of {case}",
                        _drain_limit(tb))

        budget.check(b_address, case)
        check_data(tb, port, b_address, b_event, case)
        check_data(tb, port, y_address, y_event, case)
        tags = {tlp.address: tlp.tag for _, tlp in device.requests
                if tlp.fmt_type in MEMORY_READS and tlp.address in (s_address, b_address)}
        s_done = watch.completions.get((port, tags.get(s_address)))
        b_done = watch.completions.get((port, tags.get(b_address)))
        # Behind a spill that the allocator may not pair, the parser leaves one cycle empty
        pairs.append(None if s_done is None or b_done is None else
                     b_done - s_done - watch.held_before(port, b_done))
        tb.log.info(f"{case}: S completed in cycle {s_done}, B in cycle {b_done}")
    tb.log.info(f"B's completion after S's by {pairs} cycles for AR gaps {list(FULL_GAPS)}")
    if 1 not in pairs:
        tb.model.error(f"{name}: B's completion never came in the cycle after S's ({pairs})")
    budget.report()
    await settle_and_check(tb)


# An expiry in the reassembly engine's input slot among completions in nearly every cycle.
# Read Y of ID 1 is issued with a long timeout and answered late, and read X of ID 1 behind it
# gets no completion and expires while Y is open, so X's error beat waits and takes no R.
STREAM_Y_TICKS = 24
STREAM_X_TICKS = 2
STREAM_Y_EXTRA = 600
STREAM_OPEN_ID = 0x1
STREAM_FIRST_ID = 0x2

# Rounds go on until X's expiry windows together have held this many completions. The min
# build's 14 free IDs bring a completion in only about every third cycle, so it takes more
# rounds than the default build.
STREAM_COMPLETIONS = 1000
STREAM_ROUNDS = 32


class CompletionCycles:
    """Cycle of every completion taken on one port's receive stream."""

    def __init__(self, tb, port):
        self.port = port
        self.cycles = []
        tb.links[port].rx_listeners.append(self)

    def on_rx_done(self, port, tlp, cycle):
        if port == self.port and hasattr(tlp, "is_completion") and tlp.is_completion():
            self.cycles.append(cycle)


async def _expiry_round(tb, budget, received, base, latency):
    """One round: Y, then X, then the stream of one-beat reads until Y is answered. Returns
    the addresses of the stream and the completions taken inside X's expiry window."""
    port = 0
    device = tb.devices[port]
    period = tb.model.ports[port].tick_period(tb.build)
    beat = tb.build.beat_bytes
    y_address, x_address = base, base + 0x1000
    y_latency = 4 * period + STREAM_Y_EXTRA
    device.latency = latency

    def plan(request, serial):
        if request.fmt_type in MEMORY_READS and request.address == y_address:
            return {"kind": "hold_tail", "latency": y_latency}
        if request.fmt_type in MEMORY_READS and request.address == x_address:
            return {"kind": "drop"}
        return None
    device.fault_plan = plan

    requests = len(device.requests)
    await tb.write_register(port_register(port, TIMEOUT), STREAM_Y_TICKS)
    y_event = tb.read(y_address, 1, arid=STREAM_OPEN_ID)
    await wait_for(tb, lambda: len(device.requests) > requests, 4000, "MRd of Y")
    await tb.write_register(port_register(port, TIMEOUT), STREAM_X_TICKS)
    x_event = tb.read(x_address, 1, arid=STREAM_OPEN_ID)
    await wait_for(tb, lambda: len(device.requests) > requests + 1, 4000, "MRd of X")

    # One-beat reads of every other ID until Y is answered
    stop = []
    addresses = []

    async def lane(arid):
        index = 0
        while not stop:
            address = base + 0x10000 * arid + beat * index
            index += 1
            addresses.append(address)
            await tb.read(address, 1, arid=arid).wait()

    lanes = [cocotb.start_soon(lane(arid))
             for arid in range(STREAM_FIRST_ID, 1 << tb.build.axi_id_bits)]
    await wait_for(tb, lambda: y_event.is_set(), y_latency + 4000, "R of Y")
    stop.append(True)
    await wait_for(tb, lambda: all(task.done() for task in lanes) and x_event.is_set(), 4000,
                   "the last reads of the stream and X")
    await ClockCycles(tb.dut.clk, 16)

    # X expired inside the stream
    x_piece = budget.piece(x_address)
    window = tb.model.port_models[port].tracker.window(x_piece) if x_piece else None
    if x_piece is None or window is None or x_piece.outcome != "error":
        tb.model.error(f"X at {x_address:#x} was not answered as a timeout "
                       f"({None if x_piece is None else x_piece.outcome})")
        return addresses, 0
    low, high = window
    inside = sum(1 for cycle in received.cycles if low <= cycle <= high)
    tb.log.info(f"X sent in cycle {x_piece.tx_cycle} may expire from {low} to {high}, "
                f"{inside} completions taken there ({inside / (high - low + 1):.2f} a cycle)")
    if not received.cycles or received.cycles[-1] < high:
        tb.model.error(f"the completions stopped in cycle "
                       f"{received.cycles[-1] if received.cycles else None}, before X's "
                       f"latest expiry in cycle {high}")
    return addresses, inside


@cocotb.test()
async def expiry_among_completion_stream(dut):
    """Read X of ID 1 expires behind an open read of ID 1 while one-beat reads of every other
    ID, one outstanding per ID, complete in nearly every cycle, so that the expiry takes the
    reassembly engine's input slot right after some completion beat. Each of those reads heads
    its ID, so its first R beat must come within the budget once R is free."""
    tb = await new_testbench(dut, timeout_ticks=STREAM_Y_TICKS, tick_prescaler=0)
    watch = PortWatch(tb)
    name = "expiry_among_completion_stream"
    budget = Budget(tb, watch, name)
    port = 0
    tb.devices[port].order = "fifo"
    tb.devices[port].jitter = 0
    latency = 100 if tb.build.beat_bytes == 64 else 20
    received = CompletionCycles(tb, port)
    addresses = []
    completions = 0
    rounds = 0
    while completions < STREAM_COMPLETIONS and rounds < STREAM_ROUNDS:
        base = address_in(port, 0x1000000 * (rounds + 1))
        stream, inside = await _expiry_round(tb, budget, received, base, latency)
        addresses += stream
        completions += inside
        rounds += 1
    tb.log.info(f"{rounds} rounds, {completions} completions inside X's expiry windows")

    # Every read of the stream that the target binds, by the model's rules
    if watch.r_stalls:
        tb.model.error(f"{name}: RREADY low in cycle {watch.r_stalls[0]}")
    check = tb.model.latency
    stream = set(addresses)
    bound = []
    for piece in tb.model.pieces:
        if piece.ar.addr not in stream or piece.first_r_cycle < 0:
            continue
        first = piece.first_r_cycle
        if check.reason_left_out(piece, first) is not None:
            continue
        limit = check.deadline(piece, first)
        latency = first - piece.final_rx_cycle
        bound.append(latency)
        if first > limit:
            tb.model.error(f"{name}: read ID {piece.ar.id:#x} at {piece.ar.addr:#x} has its "
                           f"final completion beat in cycle {piece.final_rx_cycle} and its "
                           f"first R beat in cycle {first}, {latency} cycles, later than "
                           f"cycle {limit} with the beats ahead of it on R")
    if len(bound) < len(stream) // 2:
        tb.model.error(f"{name}: the target binds only {len(bound)} of {len(stream)} reads")
    budget.latencies = bound
    budget.report()
    await settle_and_check(tb)


# A spilled row with the free cells in two banks or fewer. Each level is the count of cells
# that no read has reserved once the buffer is filled, and S and B need three of them.
FEW_FREE_LEVELS = (3, 4)

# S as (offset in its cell, beats, AXI size): one completion of 32 bytes whose last row lands
# in a second cell on both data widths
FEW_FREE_SPILLS = ((0x30, 2, 4), (0x3C, 2, 4), (0x38, 4, 3))


@cocotb.test()
async def spill_with_two_banks_free(dut):
    """Reads of ID 1 fill the buffer behind an open read Y of ID 1 until only three or four
    cells are unreserved. Read S of ID 1 is answered by one CplD whose last row spills into a
    second cell, and the completion of one-beat read B of ID 2 is offered in the next cycle.
    The receive parser may refuse B for a cycle to leave the spilled row its slot. B heads its
    ID and finds R free, so its first R beat must come within the budget of the cycle B is
    taken.

    The specification does not say which bank a cell write picks, so the fill cannot aim at
    banks. It gets there by counting instead. Y's cell is reserved but not written, so with n
    cells unreserved the banks hold n + 1 free cells, 4 or 5 here, as CELLS confirms before S.
    Three banks with two free cells each would need 6, so fewer than three banks hold two free
    cells when S spills, whatever the placement. Each level is run with three spill shapes."""
    tb = await _full_buffer_testbench(dut)
    watch = PortWatch(tb)
    name = "spill_with_two_banks_free"
    budget = Budget(tb, watch, name)
    port = 0
    gate = HeldCompletions(tb, port)
    device = gate.device
    device.split = "whole"
    device.latency = FULL_FILL_LATENCY
    device.jitter = 0
    beat = tb.build.beat_bytes
    cells = tb.build.cells
    trial = 0
    aimed = []
    for free in FEW_FREE_LEVELS:
        for offset, beats, size in FEW_FREE_SPILLS:
            base = address_in(port, 0x1000000 * (trial + 1))
            y_address = base
            s_address = base + 0x800000 + offset
            b_address = base + 0x900000
            fill_bytes = (cells - free - 1) * CELL_BYTES
            fills = [(base + 0x10000 + start, min(FULL_FILL_BYTES, fill_bytes - start))
                     for start in range(0, fill_bytes, FULL_FILL_BYTES)]
            device.fault_plan = _plan_by_address({y_address: NEVER, s_address: NEVER,
                                                  b_address: NEVER})
            case = (f"trial {trial}, {free} cells unreserved, S of {beats << size} bytes at "
                    f"cell offset {offset:#x}")

            # Y, then the reads that fill the buffer behind it
            y_event = tb.read(y_address, 1, arid=FULL_Y_ID)
            events = [tb.read(address, length // beat, arid=FULL_Y_ID)
                      for address, length in fills]
            addresses = {address for address, _ in fills}

            def filled():
                pieces = [piece for piece in tb.model.pieces if piece.ar.addr in addresses]
                return (len({piece.ar.serial for piece in pieces}) == len(fills)
                        and all(piece.final_rx_cycle >= 0 for piece in pieces))
            await wait_for(tb, filled, 40000, f"completions of the reads that fill the "
                           f"buffer ({case})")

            # S and B held at the device, then their completions one cycle apart
            s_event = tb.read(s_address, beats, size=size, arid=FULL_Y_ID)
            b_event = tb.read(b_address, 1, arid=FULL_B_ID)
            y_stream, s_stream, b_stream = await gate.wait_held(
                [memory_read_at(y_address), memory_read_at(s_address),
                 memory_read_at(b_address)], "MRds of Y, S and B")
            value, _ = await tb.apb.read(port_register(port, CELLS))
            seen = (value & 0x1FFF, (value >> 16) & 0x1FFF)
            expect = (free + 1, cells - free + 3)
            tb.log.info(f"{case}: CELLS {seen[0]} free, {seen[1]} reserved before S's "
                        f"completion")
            if seen != expect:
                tb.model.error(f"{case}: CELLS shows {seen[0]} free and {seen[1]} reserved, "
                               f"the fill aimed at {expect[0]} and {expect[1]}")
            if len(s_stream.tlps) != 1:
                tb.model.error(f"{case}: S is answered by {len(s_stream.tlps)} completions, "
                               f"one expected")
            start = tb.cycle + 16
            s_final = start + completion_beats(tb, s_stream) - 1
            gate.release(s_stream, start)
            gate.release(b_stream, s_final + 1)
            await wait_for(tb, lambda: b_event.is_set(), 4000, f"R of B ({case})")
            gate.release(y_stream, tb.cycle + 4)
            await _answered(tb, [y_event, s_event, b_event] + events, [], f"reads of {case}",
                            _drain_limit(tb))

            budget.check(b_address, case)
            check_data(tb, port, b_address, b_event, case)
            check_data(tb, port, y_address, y_event, case)
            s_done = watch.completions.get((port, s_stream.tag))
            b_done = watch.completions.get((port, b_stream.tag))
            aimed.append(1)
            # The parser may leave the cycle behind the spill empty, which holds B on the
            # receive stream, so the aim counts from B's offer
            held = None if b_done is None else watch.held_before(port, b_done)
            budget.alignment.append(None if s_done is None or b_done is None
                                    else b_done - s_done - held)
            tb.log.info(f"{case}: S completed in cycle {s_done}, B in cycle {b_done} after "
                        f"{held} refused cycles")
            trial += 1
    budget.expect_alignment(aimed, "B's completion in the cycle after S's")
    budget.report()
    await settle_and_check(tb)


# A CRS re-issue among one-beat completions. The configuration read meets CRS once and is
# re-issued at once, so its retry event wants the engine's input slot a few cycles after the
# CRS completion while completions of other IDs arrive in every cycle.
CRS_READ_ID = 0x1
CRS_STREAM_FIRST_ID = 0x2
CRS_BEFORE = 2
CRS_AFTER = (6, 8, 10, 12)
CRS_REGISTER = 0x10
CRS_LIMIT = 4


@cocotb.test()
async def crs_reissue_among_completion_stream(dut):
    """A configuration read of ID 1 on port 0 is answered CRS with CRS_RETRY.DELAY 0, in a run
    of one-beat completions of other IDs, one in every cycle from two cycles before the CRS
    completion to 6, 8, 10 or 12 cycles after it. The retry event sends no R beat. Every read of
    the run heads its ID with no barrier to wait for, so its first R beat must come within the
    budget, or, where R carries beats of reads that completed earlier, in the cycle after
    them. The re-issue is answered normally and the read returns its data."""
    tb, watch, schedule, gates = await _corner_testbench(dut)
    name = "crs_reissue_among_completion_stream"
    budget = Budget(tb, watch, name)
    port = 0
    gate = gates[port]
    device = gate.device
    await tb.write_register(port_register(port, CRS_RETRY), CRS_LIMIT << 16)
    received = CompletionCycles(tb, port)
    secondary = port_buses(port)[0]
    beat = tb.build.beat_bytes
    ids = list(range(CRS_STREAM_FIRST_ID, 1 << tb.build.axi_id_bits))
    config_serials = []

    def plan(request, serial):
        if request.fmt_type in CONFIG_READS:
            config_serials.append(serial)
            if len(config_serials) % 2:
                return {"kind": "crs", "latency": NEVER}
            return None
        return {"kind": "hold_tail", "latency": NEVER}
    device.fault_plan = plan

    aimed = []
    for trial, after in enumerate(CRS_AFTER):
        reads = CRS_BEFORE + after
        if reads > len(ids):
            raise AssertionError(f"{reads} stream reads need more IDs than {len(ids)}")
        register = CRS_REGISTER + 4 * trial
        addresses = [address_in(port, 0x10000 * (trial + 1) + 2 * beat * index)
                     for index in range(reads)]
        requests = len(device.requests)
        config_event = tb.read(ecam_address(secondary, 0, 0, register), 1, size=2,
                               arid=CRS_READ_ID)
        events = [tb.read(address, 1, arid=arid) for address, arid in zip(addresses, ids)]
        [crs] = await gate.wait_held([config_read_at(register)], "CfgRd")
        streams = await gate.wait_held([memory_read_at(address) for address in addresses],
                                       "MRds")
        start = tb.cycle + 16
        gate.release(crs, start)
        for index, stream in enumerate(streams):
            offset = index - CRS_BEFORE
            gate.release(stream, start + offset + (offset >= 0))
        case = (f"trial {trial}, CRS completion with {CRS_BEFORE} completions before it and "
                f"{after} after it")
        await _answered(tb, [config_event] + events, [], f"reads of {case}")

        pieces = [budget.check(address, case, behind_release=True) for address in addresses]
        for address, event in zip(addresses, events):
            check_data(tb, port, address, event, case)
        if int(config_event.data.resp) != 0:
            tb.model.error(f"{case}: configuration read answered RRESP "
                           f"{int(config_event.data.resp)}")
        configs = [tlp for _, tlp in device.requests[requests:]
                   if tlp.fmt_type in CONFIG_READS]
        if len(configs) != 2:
            tb.model.error(f"{case}: the configuration read was sent {len(configs)} times, "
                           f"twice expected")
        if None in pieces:
            continue

        # Completions on the receive stream in every cycle of the run, the CRS one included
        finals = sorted(piece.final_rx_cycle for piece in pieces)
        first = finals[0]
        run = [cycle for cycle in received.cycles if first <= cycle <= finals[-1]]
        aimed.append((reads + 1, 2))
        budget.alignment.append((len(run), finals[CRS_BEFORE] - finals[CRS_BEFORE - 1]))
        tb.log.info(f"{case}: stream completions in cycles {first} to {finals[-1]}, "
                    f"{len(run)} completions taken there")
    budget.expect_alignment(aimed, "run of completions around the CRS completion")
    budget.report()
    await settle_and_check(tb)
