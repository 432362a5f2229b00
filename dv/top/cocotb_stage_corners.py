"""Tag reuse under a small TAG_LIMIT, the inbound posted path under back-pressure, and peer TLPs
cut by containment of their source."""

import random
import struct

import cocotb
from cocotb.triggers import ClockCycles

from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from env.device import MSG_ERR_COR, MEMORY_READS, ErrorInjector, memory_bytes
from env.events import IRQ_ERR_COR, IRQ_MSI
from env.link import FC_NONPOSTED, FC_POSTED
from env.tlp_codec import memory_read_tlp, memory_write_tlp
from model.errors import LATE_DROPPED, error_register
from model.inbound import InboundRecords
from model.peer import same_tlp
from model.registers import TAGS_OUT, port_register

from .cocotb_inbound import (MSI_BASE_32, PortBWatch, _open_msi_window, _requester, _start,
                             pattern)
from .cocotb_latency_corners import NEVER, HeldCompletions, Schedule, memory_read_at
from .cocotb_p2p import (Credits, finish, injector, peer_address, peer_testbench, read,
                         requester, wait_peer_idle)
from .common import ReceiveWatch, address_in, new_testbench, settle_and_check, target_line
from .contain_common import (check_error_block, check_records, request_release, trigger,
                             wait_contained, wait_for, wait_released)

# Requirements, Targets: final completion beat to the first R beat of a read at its ID's head
R_BUDGET = 8

# The R target of the requirements (85% busy with 256-byte reads at 800 cycles of device
# latency) has the 256 tags of the default build carry 4 beats each per round trip, so a round
# trip may last at most 256 * 4 / 0.85 cycles. What it adds to the device's 800 cycles bounds
# the turnaround of a tag from its final completion beat to its next MRd.
TAG_TURNAROUND_BOUND = int(256 * 4 / 0.85) - 800

DEVICE_LATENCY = 120
STREAM_READS = 96
STREAM_IDS = (1, 2, 3, 4)


class TagWatch:
    """MRds on one port's transmit stream against the completions taken on its receive stream:
    a tag must never be sent again before the completions of its last use have ended."""

    def __init__(self, tb, port, limit):
        self.tb = tb
        self.port = port
        self.limit = limit
        self.outstanding = {}
        self.most = 0
        self.reads = []
        tb.links[port].listeners.append(self)
        tb.links[port].rx_listeners.append(self)

    def on_tx_tlp(self, port, tlp, cycle):
        if port != self.port or tlp.fmt_type not in MEMORY_READS:
            return
        if tlp.tag in self.outstanding:
            self.tb.model.error(f"cycle {cycle}: MRd with tag {tlp.tag} while the MRd sent "
                                f"with it at cycle {self.outstanding[tlp.tag]['mrd']} waits "
                                f"for its completion")
        record = {"mrd": cycle, "tag": tlp.tag, "address": tlp.address,
                  "bytes": tlp.get_be_byte_count(), "cpl": None}
        self.outstanding[tlp.tag] = record
        self.reads.append(record)
        self.most = max(self.most, len(self.outstanding))
        if len(self.outstanding) > self.limit:
            self.tb.model.error(f"cycle {cycle}: {len(self.outstanding)} MRds wait for "
                                f"completions, more than the {self.limit} tags allowed")

    def on_rx_done(self, port, tlp, cycle):
        if port != self.port or not hasattr(tlp, "is_completion") or not tlp.is_completion():
            return
        record = self.outstanding.get(tlp.tag)
        if record is None:
            self.tb.model.error(f"cycle {cycle}: completion for tag {tlp.tag}, which has no "
                                f"MRd waiting")
            return
        if int(tlp.status) != int(CplStatus.SC):
            return
        delivered = len(tlp.data) - (tlp.lower_address & 3)
        if (tlp.byte_count or 4096) <= delivered:
            record["cpl"] = cycle
            del self.outstanding[tlp.tag]


class FirstBeatWatch:
    """Cycle of the first R beat of each one-beat read, found by its data."""

    def __init__(self, tb, expected):
        self.by_data = {data: address for address, data in expected.items()}
        self.first = {}
        self.beats = []
        self.width = tb.build.beat_bytes
        tb.monitor.r_listeners.append(self)

    def on_r(self, rid, data, resp, last, cycle):
        self.beats.append(cycle)
        raw = data.to_bytes(self.width, "little")
        address = self.by_data.get(raw)
        if address is not None and address not in self.first:
            self.first[address] = cycle


async def _tag_limit_stream(dut, limit):
    tb = await new_testbench(dut, tag_limit=limit)
    device = tb.devices[0]
    device.latency = DEVICE_LATENCY
    device.jitter = 0
    device.order = "ready"
    beat = tb.build.beat_bytes
    watch = TagWatch(tb, 0, limit)

    addresses = [address_in(0, 0x10000 + beat * 3 * index) for index in range(STREAM_READS)]
    expected = {address: memory_bytes(0, address, beat) for address in addresses}
    first_beats = FirstBeatWatch(tb, expected)
    events = [tb.read(address, 1, arid=STREAM_IDS[index % len(STREAM_IDS)])
              for index, address in enumerate(addresses)]
    await wait_for(tb, lambda: all(event.is_set() for event in events), 200000,
                   f"{STREAM_READS} one-beat reads")

    # Every read returns its own bytes
    for address, event in zip(addresses, events):
        response = event.data
        if int(response.resp) != 0:
            tb.model.error(f"read at {address:#x}: resp {int(response.resp)}")
        elif bytes(response.data) != expected[address]:
            tb.model.error(f"read at {address:#x}: data differs from the device's bytes")
    if len(watch.reads) != STREAM_READS:
        tb.model.error(f"{len(watch.reads)} MRds for {STREAM_READS} one-beat reads")
    if watch.most != limit:
        tb.model.error(f"at most {watch.most} MRds waited at once, so TAG_LIMIT {limit} never "
                       f"bound the stream")

    # Completion to first R beat, allowing for R beats of other reads in between
    late = []
    for record in watch.reads:
        first = first_beats.first.get(record["address"])
        if record["cpl"] is None or first is None:
            tb.model.error(f"read at {record['address']:#x} has no final completion or no R "
                           f"beat")
            continue
        others = sum(1 for cycle in first_beats.beats if record["cpl"] < cycle < first)
        if first - record["cpl"] > R_BUDGET + others:
            late.append((record["address"], first - record["cpl"], others))
    if late:
        tb.model.error(f"{len(late)} reads over {R_BUDGET} cycles from the final completion "
                       f"beat to the first R beat, first {late[0]}")

    # Turnaround from a read's final completion to the MRd that the tag limit held back
    ordered = sorted(watch.reads, key=lambda record: record["mrd"])
    turnarounds = [ordered[index]["mrd"] - ordered[index - limit]["cpl"]
                   for index in range(limit, len(ordered))
                   if ordered[index - limit]["cpl"] is not None]
    device_times = [record["cpl"] - record["mrd"] for record in ordered
                    if record["cpl"] is not None]
    if turnarounds:
        steady = turnarounds[len(turnarounds) // 4:]
        period = (ordered[-1]["mrd"] - ordered[limit]["mrd"]) / (len(ordered) - 1 - limit)
        target_line(tb, f"tag turnaround at TAG_LIMIT {limit}",
                    f"{min(steady)} to {max(steady)} cycles, device {min(device_times)} to "
                    f"{max(device_times)} cycles, {period:.2f} cycles per read",
                    f"at most {TAG_TURNAROUND_BOUND}")
        worst = max(turnarounds)
        if worst > TAG_TURNAROUND_BOUND:
            tb.model.error(f"a tag took {worst} cycles from its final completion beat to the "
                           f"next MRd, more than {TAG_TURNAROUND_BOUND}")
    else:
        tb.model.error("no MRd waited for a tag")
    await settle_and_check(tb)


@cocotb.test()
async def tag_limit_one_stream(dut):
    """TAG_LIMIT 1 and a stream of one-beat reads that the device answers after a fixed
    latency: each MRd waits for the last one's completion, no tag is reused while it waits,
    every read returns its data and the tag turns around within the budget."""
    await _tag_limit_stream(dut, 1)


@cocotb.test()
async def tag_limit_two_stream(dut):
    """As tag_limit_one_stream with TAG_LIMIT 2, two MRds waiting at a time."""
    await _tag_limit_stream(dut, 2)


# Tags 0 to 255, the only ones a port hands out while TEN_BIT_TAGS is clear
EIGHT_BIT_TAGS = 256
WAITING_READS = 4
EXHAUST_IDS = 16

# Cycles in which a port with every usable tag out is watched for an MRd that must not come
STALL_WATCH = 400


async def _tags_out(tb, port):
    value, error = await tb.apb.read(port_register(port, TAGS_OUT))
    if error:
        tb.model.error(f"PSLVERR reading TAGS_OUT of port {port}")
    return value & 0x7FF


@cocotb.test()
async def eight_bit_tags_exhausted(dut):
    """TEN_BIT_TAGS clear and TAG_LIMIT 0 on a build of more than 256 tags. One-beat reads
    whose completions the device holds take every tag below 256, and four more wait. One
    answered read frees one tag, so exactly one waiting MRd follows with that tag, then the
    rest are answered. No MRd carries a tag above 255 or reuses a tag still in use, and every
    read returns its data with OKAY in per-ID order."""
    tb = await new_testbench(dut, tag_limit=0, ten_bit_tags=False)
    if tb.build.tags <= EIGHT_BIT_TAGS:
        raise AssertionError(f"a build of {tb.build.tags} tags has no tag above 255")
    gate = HeldCompletions(tb, 0)
    device = gate.device
    watch = TagWatch(tb, 0, EIGHT_BIT_TAGS)
    beat = tb.build.beat_bytes
    ids = min(EXHAUST_IDS, 1 << tb.build.axi_id_bits)
    total = EIGHT_BIT_TAGS + WAITING_READS
    addresses = [address_in(0, 0x10000 + beat * index) for index in range(total)]
    expected = {address: memory_bytes(0, address, beat) for address in addresses}
    first_beats = FirstBeatWatch(tb, expected)
    arids = [index % ids for index in range(total)]
    events = [tb.read(address, 1, arid=arid) for address, arid in zip(addresses, arids)]

    # Every tag below 256 out, the last reads waiting for one
    await wait_for(tb, lambda: len(watch.reads) >= EIGHT_BIT_TAGS, 20000,
                   f"{EIGHT_BIT_TAGS} MRds")
    await ClockCycles(dut.clk, STALL_WATCH)
    tags = sorted(record["tag"] for record in watch.reads)
    if tags != list(range(EIGHT_BIT_TAGS)):
        tb.model.error(f"{len(watch.reads)} MRds went out with every completion held, tags "
                       f"{tags[:4]} to {tags[-4:]}, expected tags 0 to 255 once each")
    if any(event.is_set() for event in events):
        tb.model.error("a read was answered while every completion was held")
    tags_out = await _tags_out(tb, 0)
    if tags_out != EIGHT_BIT_TAGS:
        tb.model.error(f"TAGS_OUT {tags_out} with every tag below 256 out, expected "
                       f"{EIGHT_BIT_TAGS}")

    # One read answered, the head of an ID picked by the seed. Its tag is then the only free
    # tag below 256, so the first waiting read must take it.
    chosen = addresses[tb.random.randrange(ids)]
    answered = next(record for record in watch.reads if record["address"] == chosen)
    stream = gate.held(memory_read_at(chosen))
    if stream is None:
        raise AssertionError(f"no held completion for the read at {chosen:#x}")
    gate.release(stream, tb.cycle + 8)
    await wait_for(tb, lambda: len(watch.reads) > EIGHT_BIT_TAGS,
                   4 * TAG_TURNAROUND_BOUND, "the MRd of the first waiting read")
    await ClockCycles(dut.clk, STALL_WATCH)
    if len(watch.reads) != EIGHT_BIT_TAGS + 1:
        tb.model.error(f"{len(watch.reads) - EIGHT_BIT_TAGS} MRds of waiting reads after one "
                       f"read was answered, expected 1")
    if len(watch.reads) > EIGHT_BIT_TAGS:
        follower = watch.reads[EIGHT_BIT_TAGS]
        where = f"the MRd of the first waiting read at cycle {follower['mrd']}"
        if follower["address"] != addresses[EIGHT_BIT_TAGS]:
            tb.model.error(f"{where} is for {follower['address']:#x}, expected "
                           f"{addresses[EIGHT_BIT_TAGS]:#x}")
        if follower["tag"] != answered["tag"]:
            tb.model.error(f"{where} carries tag {follower['tag']}, expected {answered['tag']}, "
                           f"the only tag below 256 back")
        if answered["cpl"] is None or follower["mrd"] <= answered["cpl"]:
            tb.model.error(f"{where} went out before the completion of tag {answered['tag']} "
                           f"(taken at {answered['cpl']})")
        else:
            turnaround = follower["mrd"] - answered["cpl"]
            target_line(tb, "tag turnaround with every tag below 256 out",
                        f"{turnaround} cycles", f"at most {TAG_TURNAROUND_BOUND}")
            if turnaround > TAG_TURNAROUND_BOUND:
                tb.model.error(f"{where} came {turnaround} cycles after the completion that "
                               f"freed its tag, more than {TAG_TURNAROUND_BOUND}")
    if not events[addresses.index(chosen)].is_set():
        tb.model.error(f"the answered read at {chosen:#x} got no R")
    tags_out = await _tags_out(tb, 0)
    if tags_out != EIGHT_BIT_TAGS:
        tb.model.error(f"TAGS_OUT {tags_out} with the freed tag reused, expected "
                       f"{EIGHT_BIT_TAGS}")

    # The rest answered in random order, later MRds after the device's latency
    device.fault_plan = None
    device.order = "random"
    for held in device.streams:
        if held.ready >= NEVER:
            held.ready = tb.cycle + 4
    await wait_for(tb, lambda: all(event.is_set() for event in events), 40000,
                   f"answers to {total} reads")

    # Data, OKAY and per-ID order
    for address, event in zip(addresses, events):
        if not event.is_set():
            continue
        response = event.data
        if int(response.resp) != 0:
            tb.model.error(f"read at {address:#x}: resp {int(response.resp)}")
        elif bytes(response.data) != expected[address]:
            tb.model.error(f"read at {address:#x}: data differs from the device's bytes")
    for arid in range(ids):
        cycles = [first_beats.first.get(address) for address, read_id in zip(addresses, arids)
                  if read_id == arid]
        if None in cycles or cycles != sorted(cycles):
            tb.model.error(f"ID {arid}: R beats at {cycles}, not in AR order")

    # Tags and outstanding MRds over the whole run
    if len(watch.reads) != total:
        tb.model.error(f"{len(watch.reads)} MRds for {total} one-beat reads")
    high = [record for record in watch.reads if record["tag"] >= EIGHT_BIT_TAGS]
    if high:
        tb.model.error(f"{len(high)} MRds with tags above 255 while TEN_BIT_TAGS is clear, "
                       f"first tag {high[0]['tag']} at cycle {high[0]['mrd']}")
    if watch.most != EIGHT_BIT_TAGS:
        tb.model.error(f"at most {watch.most} MRds waited at once, expected {EIGHT_BIT_TAGS}")
    tb.log.info(f"{total} reads, {watch.most} MRds waiting at most, {tb.cycle} cycles")
    await settle_and_check(tb)


# Inbound posted requests
POSTED_ITEMS = 320
WRITE_SIZES = (64, 128)


def phased_pauses(seed):
    """Endless pause pattern of held runs, free runs and runs paused at random, so that queues
    fill up, drain empty and refill one entry at a time."""
    generator = random.Random(seed)
    while True:
        phase = generator.randrange(3)
        length = generator.randrange(4, 160)
        for _ in range(length):
            if phase == 0:
                yield True
            elif phase == 1:
                yield False
            else:
                yield generator.random() < 0.5


class PostedCredits:
    """Keeps a device within the posted credits its port advertised at link up plus every
    release reported since, and counts the sends that had to wait."""

    def __init__(self, tb, port):
        self.tb = tb
        self.link = tb.links[port]
        self.advert = tb.links[port].advert
        self.sent = [0, 0]
        self.start = list(self.link.released[FC_POSTED])
        self.waits = 0

    def released(self):
        released = self.link.released[FC_POSTED]
        return released[0] - self.start[0], released[1] - self.start[1]

    def _fits(self, data):
        headers, data_credits = self.released()
        return (self.sent[0] + 1 <= self.advert["posted_hdr"] + headers
                and self.sent[1] + data <= self.advert["posted_data"] + data_credits)

    async def take(self, data):
        if not self._fits(data):
            self.waits += 1
            await wait_for(self.tb, lambda: self._fits(data), 40000,
                           f"posted credits of port {self.link.index}")
        self.sent[0] += 1
        self.sent[1] += data


class ReceivedAt:
    """Cycle of the last beat of every TLP taken on the receive streams, by TLP object."""

    def __init__(self, tb):
        self.cycles = {}
        for link in tb.links:
            link.rx_listeners.append(self)

    def on_rx_done(self, port, tlp, cycle):
        self.cycles[id(tlp)] = cycle


class PostedReleases:
    """Every posted release reported on one port's fc_release_o, as (cycle, hdr, data)."""

    def __init__(self, tb, port):
        self.sig = tb.links[port].sig
        self.reports = []
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        sig = self.sig
        if int(sig["fc_release_posted_valid"].value):
            self.reports.append((cycle, int(sig["fc_release_posted_hdr"].value),
                                 int(sig["fc_release_posted_data"].value)))


class IrqReady:
    """Drives irq_ready_i from a pause pattern and counts the cycles a record was refused."""

    def __init__(self, tb, pauses):
        self.dut = tb.dut
        self.pauses = pauses
        self.held = 0
        self.running = True
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        if int(self.dut.irq_valid.value) and not int(self.dut.irq_ready.value):
            self.held += 1
        self.dut.irq_ready.value = int(not self.running or not next(self.pauses))


@cocotb.test()
async def posted_mix_backpressure(dut):
    """Device writes, MSI writes and ERR_COR messages interleaved on up to two ports at the
    full posted credits, with AW, W and B of host memory and the record stream held in runs.
    Each record leaves after the B of every write its port received before it, records keep
    each port's order, every write lands, every posted TLP releases its credits once, and a
    device within its credits never sees rx_ready_o low."""
    tb = await _start(dut)
    tb.model.containment.accept_completions = False
    await _open_msi_window(tb, MSI_BASE_32, MSI_BASE_32 + 0xFFF)
    ports = list(range(min(2, tb.build.ports)))
    write_if = tb.memory.write_if
    channels = (write_if.aw_channel, write_if.w_channel, write_if.b_channel)
    for index, channel in enumerate(channels):
        channel.set_pause_generator(phased_pauses(tb.seed + 31 + index))
    irq_ready = IrqReady(tb, phased_pauses(tb.seed + 7))
    records = InboundRecords()
    watches = {port: ReceiveWatch(tb, port) for port in ports}
    b_watches = {port: PortBWatch(tb, port) for port in ports}
    credits = {port: PostedCredits(tb, port) for port in ports}
    received = ReceivedAt(tb)
    releases = {port: PostedReleases(tb, port) for port in ports}
    posted = {port: [] for port in ports}
    start = tb.cycle

    # Per port, each record's TLP with the number of writes received before it
    plans = {port: [] for port in ports}
    writes = {port: [] for port in ports}

    async def device(port):
        generator = random.Random(tb.seed * 13 + port)
        sender = ErrorInjector(tb.links[port], tb.model.ports[port].requester_id)
        base = 0x40000 + 0x10000 * port
        for index in range(POSTED_ITEMS):
            choice = generator.random()
            who = _requester(tb, port) | generator.randrange(4)
            if choice < 0.55:
                size = generator.choice(WRITE_SIZES)
                address = base + 0x80 * index
                await credits[port].take(size // 16)
                sent = sender.memory_write(address, pattern(address ^ 0x3C, size),
                                           requester_id=who)
                writes[port].append((address, size))
                posted[port].append((sent, size // 16))
            elif choice < 0.85:
                address = MSI_BASE_32 + 0x100 * port + 4 * generator.randrange(64)
                data = generator.getrandbits(32)
                await credits[port].take(1)
                sent = sender.memory_write(address, struct.pack("<L", data), requester_id=who)
                records.expect(port, IRQ_MSI, who, address, data)
                plans[port].append((len(writes[port]), sent))
                posted[port].append((sent, 1))
            else:
                await credits[port].take(0)
                sent = sender.message(MSG_ERR_COR, requester_id=who)
                records.expect(port, IRQ_ERR_COR, who, 0, 0)
                plans[port].append((len(writes[port]), sent))
                posted[port].append((sent, 0))
            if generator.random() < 0.1:
                await ClockCycles(dut.clk, generator.randrange(1, 30))

    tasks = [cocotb.start_soon(device(port)) for port in ports]
    await wait_for(tb, lambda: all(task.done() for task in tasks), 400000, "posted traffic")
    total = sum(len(plan) for plan in plans.values())
    kinds = (IRQ_MSI, IRQ_ERR_COR)
    await wait_for(tb, lambda: sum(len(tb.irq.of_kind(kind)) for kind in kinds) >= total,
                   200000, f"{total} records")
    for channel in channels:
        channel.clear_pause_generator()
        channel.pause = False
    irq_ready.running = False
    await ClockCycles(dut.clk, 400)

    # Records after the B of every earlier write of their port, in each port's order
    barrier_waits = 0
    for problem in records.problems(tb.irq.records, set(kinds)):
        tb.model.error(problem)
    for port in ports:
        taken = [record[0] for record in tb.irq.records
                 if record[1] in kinds and record[2] == port]
        b_cycles = b_watches[port].cycles
        if len(b_cycles) != len(writes[port]):
            tb.model.error(f"port {port}: {len(b_cycles)} B responses for "
                           f"{len(writes[port])} device writes")
        for index, (cycle, (before, sent)) in enumerate(zip(taken, plans[port])):
            if not before:
                continue
            if len(b_cycles) < before or cycle <= b_cycles[before - 1]:
                seen = b_cycles[before - 1] if len(b_cycles) >= before else None
                tb.model.error(f"port {port} record {index} taken at cycle {cycle}, before the B "
                               f"of write {before - 1} received ahead of it (B at {seen})")
                break
            if b_cycles[before - 1] > received.cycles.get(id(sent), cycle):
                barrier_waits += 1
        for address, size in writes[port]:
            if tb.memory.read(address, size) != pattern(address ^ 0x3C, size):
                tb.model.error(f"port {port} device write at {address:#x} not in memory")
                break

        # Every posted TLP reports its header and data credits once, in arrival order and
        # after its last beat
        released = credits[port].released()
        if released != tuple(credits[port].sent):
            tb.model.error(f"port {port}: {released} posted header and data credits released "
                           f"for {tuple(credits[port].sent)} sent")
        reports = releases[port].reports
        if len(reports) != len(posted[port]):
            tb.model.error(f"port {port}: {len(reports)} posted release reports for "
                           f"{len(posted[port])} posted TLPs")
        for index, ((cycle, hdr, data), (sent, credit)) in enumerate(zip(reports,
                                                                         posted[port])):
            last_beat = received.cycles.get(id(sent))
            if (hdr, data) != (1, credit) or last_beat is None or cycle <= last_beat:
                tb.model.error(f"port {port} posted release {index} at cycle {cycle}: {hdr} "
                               f"header and {data} data credits, expected 1 and {credit} after "
                               f"the TLP's last beat at {last_beat}")
                break
        stalls = watches[port].stalls_since(start)
        if stalls:
            tb.model.error(f"port {port}: rx_ready_o low in {len(stalls)} cycles with a beat "
                           f"offered, first at {stalls[0]}, while the device kept to its "
                           f"credits")

    # The corners this test is about must have been reached
    waits = sum(credit.waits for credit in credits.values())
    tb.log.info(f"{total} records, {barrier_waits} of them received before the B they "
                f"waited for, {sum(len(w) for w in writes.values())} writes, {waits} sends "
                f"waited for credits, record stream held {irq_ready.held} cycles, "
                f"{tb.cycle - start} cycles")
    if not barrier_waits:
        tb.model.error("no record arrived before the B of a write ahead of it")
    if not waits:
        tb.model.error("no device ever waited for posted credits, so the posted queues never "
                       "filled")
    if not irq_ready.held:
        tb.model.error("the record stream was never held")
    if not all(plans.values()) or not all(writes.values()):
        tb.model.error("a port sent no records or no writes")
    await tb.wait_idle(limit=100000)
    await check_error_block(tb)
    check_records(tb)
    await settle_and_check(tb)


# Peer TLPs cut by containment of their source
SOURCE = 0
TARGET = 1
PEER_BYTES = 256
CONTAINED_HOLD = 120
CONTROL_LEAD = 400

# A peer read waits for a table entry and a reservation before it leaves the router, so its
# sweep starts further ahead of the trigger to show reads that get through
READ_LEAD = 24


class BeatLog:
    """Every beat taken on one port's receive stream, as (cycle, sop, eop)."""

    def __init__(self, tb, port):
        self.sig = tb.links[port].sig
        self.beats = []
        tb.clock.samplers.append(self.step)

    def step(self, cycle):
        sig = self.sig
        if int(sig["rx_valid"].value) and int(sig["rx_ready"].value):
            self.beats.append((cycle, bool(int(sig["rx_sop"].value)),
                               bool(int(sig["rx_eop"].value))))

    def tlp_after(self, cycle):
        """sop and eop cycles of the first TLP whose sop beat was taken after cycle."""
        sop = next((beat[0] for beat in self.beats if beat[0] > cycle and beat[1]), None)
        if sop is None:
            return None, None
        eop = next((beat[0] for beat in self.beats if beat[0] >= sop and beat[2]), None)
        return sop, eop


class TransmitLog:
    """Every TLP sent on one port's transmit stream."""

    def __init__(self, tb, port):
        self.port = port
        self.tlps = []
        tb.links[port].listeners.append(self)

    def on_tx_tlp(self, port, tlp, cycle):
        if port == self.port:
            self.tlps.append((cycle, tlp))


def _beats_of(tb, payload_bytes):
    return max(1, -(-payload_bytes // tb.build.beat_bytes))


class PeerCut:
    """One TLP of the source sent around a trigger of the source's containment."""

    def __init__(self, kind, tlp, sop, eop, rise, late):
        self.kind = kind
        self.tlp = tlp
        self.sop = sop
        self.eop = eop
        self.rise = rise
        self.late = late


class PeerContainSweep:
    """Triggers and releases the source port once per TLP, with the TLP's sop beat placed at a
    chosen cycle from the rise of link_disable_o."""

    def __init__(self, tb):
        self.tb = tb
        self.schedule = Schedule(tb)
        self.beats = BeatLog(tb, SOURCE)
        self.out = TransmitLog(tb, TARGET)
        self.source_out = TransmitLog(tb, SOURCE)
        self.credits = Credits(tb, SOURCE)
        self.target_credits = Credits(tb, TARGET)
        self.cuts = []
        self.trigger_to_rise = None
        self.push_to_sop = None
        self.serial = 0

    async def late_dropped(self):
        value, error = await self.tb.apb.read(error_register(SOURCE, LATE_DROPPED))
        if error:
            self.tb.model.error("PSLVERR reading LATE_DROPPED")
        return value

    async def contain(self, push, delay):
        """Start the trigger write and run push() delay cycles after its start (before it
        for a negative delay). Returns the cycle push() ran and the rise of link_disable_o."""
        tb = self.tb
        follower = tb.followers[SOURCE]
        rises = len(follower.rises)
        pushed = []

        def run():
            pushed.append(tb.cycle)
            push()

        now = tb.cycle
        self.schedule.at(now + 2 + max(0, delay), run)
        if delay < 0:
            await ClockCycles(tb.dut.clk, 2 - delay)
        else:
            await ClockCycles(tb.dut.clk, 2)
        started = tb.cycle
        await trigger(tb, SOURCE)
        await wait_for(tb, lambda: len(follower.rises) > rises, 200, "link_disable_o rise")
        rise = follower.rises[-1] if len(follower.rises) > rises else None
        if self.trigger_to_rise is None and rise is not None:
            self.trigger_to_rise = rise - started
        await wait_for(tb, lambda: bool(pushed), 400, "the scheduled send")
        return (pushed[0] if pushed else None), rise

    async def release(self):
        tb = self.tb
        await wait_contained(tb, SOURCE)
        await ClockCycles(tb.dut.clk, CONTAINED_HOLD)
        await request_release(tb, SOURCE)
        await wait_released(tb, SOURCE)
        self.credits = Credits(tb, SOURCE)

    def write_tlp(self):
        self.serial += 1
        address = peer_address(TARGET, 0x10000 + 0x400 * self.serial)
        data = bytes((self.serial * 7 + index) & 0xFF for index in range(PEER_BYTES))
        return address, data

    async def calibrate(self):
        """One control write well ahead of a trigger: it must reach the target whole, and it
        gives the cycles from a send to its sop beat and from the trigger write to the rise."""
        tb = self.tb
        address, data = self.write_tlp()
        await self.credits.room(FC_POSTED, 48, PEER_BYTES // 16)
        sent = []

        def push():
            sent.append(injector(tb, SOURCE).memory_write(
                address, data, requester_id=requester(tb, SOURCE), kind="peer"))

        pushed, rise = await self.contain(push, -CONTROL_LEAD)
        await self.release()
        sop, eop = self.beats.tlp_after(pushed)
        self.push_to_sop = sop - pushed
        self.cuts.append(PeerCut("control", sent[0].tlp, sop, eop, rise, 0))
        tb.log.info(f"trigger write to rise {self.trigger_to_rise} cycles, send to sop beat "
                    f"{self.push_to_sop} cycles")

    async def sweep(self, kind, make, beats, lead=6):
        """make() returns (push, tlp) for one TLP. Its sop beat is placed from beats + lead
        cycles before the rise of link_disable_o to 3 cycles after it."""
        tb = self.tb
        for offset in range(-beats - lead, 4):
            before = await self.late_dropped()
            push, tlp = await make()
            delay = self.trigger_to_rise + offset - self.push_to_sop
            pushed, rise = await self.contain(push, delay)
            await self.release()
            sop, eop = self.beats.tlp_after(pushed)
            after = await self.late_dropped()
            if sop is None or eop is None or rise is None:
                tb.model.error(f"{kind} at offset {offset}: sop {sop}, eop {eop}, rise {rise} "
                               f"after the send at {pushed}, beats {self.beats.beats[-6:]}")
                continue
            self.cuts.append(PeerCut(kind, tlp, sop, eop, rise, after - before))

    def check(self, kind, beats):
        tb = self.tb
        cuts = [cut for cut in self.cuts if cut.kind == kind]
        offsets = sorted({cut.sop - cut.rise for cut in cuts})
        wanted = set(range(-beats - 1, 2))
        if not wanted <= set(offsets):
            tb.model.error(f"{kind}: sop beats at {offsets} cycles from the rise, "
                           f"{sorted(wanted)} wanted")
        for cut in cuts:
            seen = [cycle for cycle, tlp in self.out.tlps if same_tlp(tlp, cut.tlp)]
            where = (f"{kind} with sop {cut.sop - cut.rise} and eop {cut.eop - cut.rise} cycles "
                     f"from the rise of link_disable_o")
            if len(seen) > 1:
                tb.model.error(f"{where} reached port {TARGET} {len(seen)} times")
            if seen and cut.eop >= cut.rise:
                tb.model.error(f"{where} reached port {TARGET} at cycle {seen[0]}, although "
                               f"its source was contained before its last beat")
            expected_late = 1 if cut.sop >= cut.rise else 0
            if cut.late != expected_late:
                tb.model.error(f"{where}: LATE_DROPPED rose by {cut.late}, {expected_late} "
                               f"expected")
        if kind != "completion":
            sent = [cut.tlp for cut in self.cuts]
            source_id = requester(tb, SOURCE)
            for cycle, tlp in self.out.tlps:
                if not tlp.is_completion() and int(tlp.requester_id) == source_id \
                        and not any(same_tlp(tlp, other) for other in sent):
                    tb.model.error(f"port {TARGET} cycle {cycle}: {tlp!r} matches no TLP that "
                                   f"port {SOURCE}'s device sent")
        through = [cut.sop - cut.rise for cut in cuts if self.delivered(cut)]
        tb.log.info(f"{kind}: sop offsets {offsets}, through at {through}")

    def delivered(self, cut):
        return any(same_tlp(tlp, cut.tlp) for _, tlp in self.out.tlps)

    def check_control(self):
        tb = self.tb
        for cut in self.cuts:
            if cut.kind == "control" and not self.delivered(cut):
                tb.model.error(f"the control write, whole {cut.rise - cut.eop} cycles before "
                               f"the trigger, never reached port {TARGET}")


async def _peer_sweep_testbench(dut):
    tb = await peer_testbench(dut, timeout_ticks=64)
    tb.devices[TARGET].latency = 30
    sweep = PeerContainSweep(tb)
    await sweep.calibrate()
    return tb, sweep


async def _peer_finish(tb, sweep, kind, beats):
    await wait_peer_idle(tb)
    sweep.check_control()
    sweep.check(kind, beats)
    await finish(tb)


@cocotb.test()
async def peer_contain_sweep_write(dut):
    """Peer writes of 256 bytes from port 0 to port 1 with port 0 contained at every beat of
    the write and around it. Port 1 sends only whole writes and never one whose last beat came
    after containment started, and LATE_DROPPED counts a write exactly when its first beat
    came while port 0 was contained."""
    tb, sweep = await _peer_sweep_testbench(dut)
    beats = _beats_of(tb, PEER_BYTES)

    async def make():
        address, data = sweep.write_tlp()
        await sweep.credits.room(FC_POSTED, 48, PEER_BYTES // 16)

        def push():
            injector(tb, SOURCE).memory_write(address, data, requester_id=requester(tb, SOURCE),
                                              kind="peer")

        return push, memory_write_tlp(requester(tb, SOURCE), address, data)

    await sweep.sweep("write", make, beats)
    await _peer_finish(tb, sweep, "write", beats)


@cocotb.test()
async def peer_contain_sweep_read(dut):
    """Peer reads from port 0 to port 1 with port 0 contained around the read's one beat."""
    tb, sweep = await _peer_sweep_testbench(dut)

    async def make():
        sweep.serial += 1
        address = peer_address(TARGET, 0x20000 + 0x400 * sweep.serial)
        tag = sweep.serial & 0xFF
        await sweep.credits.room(FC_NONPOSTED, 24)

        def push():
            injector(tb, SOURCE).memory_read(address, PEER_BYTES,
                                             requester_id=requester(tb, SOURCE), tag=tag,
                                             kind="peer")

        return push, memory_read_tlp(requester(tb, SOURCE), address, PEER_BYTES, tag)

    await sweep.sweep("read", make, 1, lead=READ_LEAD)
    await _peer_finish(tb, sweep, "read", 1)


@cocotb.test()
async def peer_contain_sweep_completion(dut):
    """Completions of 256 bytes from port 0 for peer reads of port 1, with port 0 contained at
    every beat of the completion and around it. Port 1 gets exactly one answer per read:
    the whole completion, or the router's UR answer for the remaining bytes when the
    completion was dropped, never a cut completion."""
    tb, sweep = await _peer_sweep_testbench(dut)
    beats = _beats_of(tb, PEER_BYTES)
    tb.devices[SOURCE].fault_plan = lambda request, serial: {"kind": "drop"}
    reads = {}

    async def make():
        sweep.serial += 1
        tag = sweep.serial & 0xFF
        address = peer_address(SOURCE, 0x30000 + 0x400 * sweep.serial)
        issued = len(sweep.source_out.tlps)
        await read(tb, sweep.target_credits, TARGET, address, PEER_BYTES, tag)
        await wait_for(tb, lambda: any(tlp.fmt_type in MEMORY_READS and tlp.tag == tag
                                       for _, tlp in sweep.source_out.tlps[issued:]),
                       2000, f"peer read tag {tag} on port {SOURCE}")
        cpl = Tlp()
        cpl.fmt_type = TlpType.CPL_DATA
        cpl.completer_id = PcieId(tb.devices[SOURCE].bus, 0, 0)
        cpl.requester_id = PcieId.from_int(requester(tb, TARGET))
        cpl.tag = tag
        cpl.byte_count = PEER_BYTES
        cpl.lower_address = address & 0x7F
        cpl.set_data(memory_bytes(SOURCE, address, PEER_BYTES))
        reads[tag] = cpl

        def push():
            tb.links[SOURCE].send(cpl)

        return push, cpl

    await sweep.sweep("completion", make, beats)
    await wait_peer_idle(tb)
    completer = tb.model.ports[SOURCE].requester_id
    for tag, cpl in reads.items():
        answers = [tlp for _, tlp in sweep.out.tlps
                   if tlp.is_completion() and tlp.tag == tag
                   and int(tlp.requester_id) == requester(tb, TARGET)]
        whole = [tlp for tlp in answers if same_tlp(tlp, cpl)]
        refused = [tlp for tlp in answers if tlp.fmt_type == TlpType.CPL
                   and int(tlp.status) == int(CplStatus.UR)
                   and (tlp.byte_count or 4096) == PEER_BYTES
                   and tlp.lower_address == cpl.lower_address
                   and int(tlp.completer_id) == completer]
        if len(answers) != 1 or len(whole) + len(refused) != 1:
            tb.model.error(f"peer read tag {tag}: {len(answers)} completions on port {TARGET}, "
                           f"{len(whole)} of them the device's and {len(refused)} a UR answer")
    sweep.check_control()
    sweep.check("completion", beats)
    await finish(tb)
