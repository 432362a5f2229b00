"""Measured targets: R busy, completion-to-R latency and link throughput."""

import cocotb
from cocotb.triggers import ClockCycles

from .common import address_in, new_testbench, settle_and_check, target_line

LINK_SHARE = 31.5 / 34.1
READ_BYTES = 256


class BeatCycles:
    """Cycle of every R beat, to tell where R sat idle."""

    def __init__(self):
        self.cycles = []

    def on_r(self, rid, data, resp, last, cycle):
        self.cycles.append(cycle)


async def _r_busy(dut, name, ports, one_id, read_bytes=READ_BYTES):
    """With one_id, each port is read by a single ID of its own, because one ID spread over
    several ports is serialized by the per-ID target rule. Every run moves the same number of
    beats."""
    tb = await new_testbench(dut)
    for device in tb.devices:
        device.latency = 800
        device.split = "rcb"
        device.rcb = 64
        device.order = "random"
    beat_cycles = BeatCycles()
    tb.monitor.r_listeners.append(beat_cycles)
    beats = max(1, read_bytes // tb.build.beat_bytes)
    reads = 1600 * READ_BYTES // read_bytes
    used = min(ports, tb.build.ports)
    for index in range(reads):
        port = index % used
        tb.read(address_in(port, read_bytes * index), beats, arid=port if one_id else index % 256)
    await tb.wait_idle(limit=200000)
    monitor = tb.monitor
    span = monitor.r_last - monitor.r_first + 1
    busy = monitor.r_beats / span
    gaps = [(before, after) for before, after in zip(beat_cycles.cycles, beat_cycles.cycles[1:])
            if after - before > 1]
    idle = sum(after - before - 1 for before, after in gaps)
    if gaps:
        tb.log.info(f"{name}: {idle} idle R cycles in {len(gaps)} gaps, the last one ending at "
                    f"cycle {gaps[-1][1]}, R from cycle {monitor.r_first} to {monitor.r_last}")
    target_line(tb, name, f"{100 * busy:.1f}% R busy over {span} cycles "
                f"({monitor.r_beats} beats)", ">= 85%")
    if busy < 0.85:
        tb.model.error(f"{name}: R busy {100 * busy:.1f}% below 85%")
    await settle_and_check(tb)


@cocotb.test()
async def r_busy_many_ids_one_port(dut):
    await _r_busy(dut, "r_busy_many_ids_one_port", 1, False)


@cocotb.test()
async def r_busy_many_ids_all_ports(dut):
    await _r_busy(dut, "r_busy_many_ids_all_ports", 4, False)


@cocotb.test()
async def r_busy_one_id_one_port(dut):
    await _r_busy(dut, "r_busy_one_id_one_port", 1, True)


@cocotb.test()
async def r_busy_one_id_all_ports(dut):
    await _r_busy(dut, "r_busy_one_id_all_ports", 4, True)


@cocotb.test()
async def r_busy_one_id_one_port_64_bytes(dut):
    await _r_busy(dut, "r_busy_one_id_one_port_64_bytes", 1, True, read_bytes=64)


@cocotb.test()
async def cpl_to_r_latency(dut):
    tb = await new_testbench(dut)
    largest = tb.build.beat_bytes.bit_length() - 1
    shapes = [(1, largest), (4, largest), (2, 2), (16, largest), (1, 0)]
    for port in range(tb.build.ports):
        tb.devices[port].latency = 30
        for index, (beats, size) in enumerate(shapes):
            for split in ("rcb", "whole"):
                tb.devices[port].split = split
                tb.read(address_in(port, 0x1000 * index + 0x40), beats, size=size, arid=index)
                await tb.wait_idle(settle=4)
    for piece, latency in tb.scoreboard.latencies:
        if latency > 8:
            tb.log.info(f"latency {latency}: port {piece.port} AR {piece.ar.serial} beats "
                        f"{len(piece.beats)} size {piece.ar.size} piece {piece.index} "
                        f"final completion at {piece.final_rx_cycle}, first R at "
                        f"{piece.first_r_cycle}")
    latencies = [latency for _, latency in tb.scoreboard.latencies]
    worst = max(latencies) if latencies else None
    target_line(tb, "cpl_to_r_latency", f"{worst} cycles worst over {len(latencies)} pieces",
                "<= 8")
    if worst is None or worst > 8:
        tb.model.error(f"final completion to first R beat: {worst} cycles")

    # Every piece measured here meets the conditions of the model's own check
    check = tb.model.latency
    if check.checked < len(latencies):
        tb.model.error(f"the model's latency check took {check.checked} pieces of the "
                       f"{len(latencies)} measured")
    await settle_and_check(tb)


# Architecture, Budgets: a piece holds its cells for the issue time (about 0.03 us), the
# device latency, the time its data takes on the link and the time until its cells drain. The
# link stays full while both the buffer and the tags cover that hold at the link rate.
ISSUE_CYCLES = 16
LATENCY_CYCLES = 1066
PIECE_LIMIT = 512
FULL_LINK = 0.97


def budget_share(build, mrrs):
    """Share of the link that the architecture's budget gives at 2 us device latency, with
    pieces cut at the smaller of MRRS and the default piece limit."""
    piece = min(mrrs, max(PIECE_LIMIT, build.cells * 64 // min(build.tags, 256)), 4096)
    piece_beats = piece / build.beat_bytes
    hold = ISSUE_CYCLES + LATENCY_CYCLES + piece_beats / LINK_SHARE + piece_beats
    need = LINK_SHARE * build.beat_bytes * hold
    held = min(build.cells * 64, min(build.tags, 256) * piece)
    return min(1.0, held / need)


async def _throughput(dut, mrrs, minimum):
    tb = await new_testbench(dut, mrrs=mrrs)
    link = tb.links[0]
    link.rx_rate = LINK_SHARE
    # Completions of each piece come back to back once its latency has passed, as the budget
    # assumes; random tag order would stretch every piece's hold time.
    device = tb.devices[0]
    device.latency = LATENCY_CYCLES
    device.split = "rcb"
    device.order = "fifo"
    beats = 4096 // tb.build.beat_bytes
    reads = 160
    for index in range(reads):
        tb.read(address_in(0, 4096 * index), beats, arid=index % 64)
    expected = reads * 4096 // tb.build.beat_bytes
    first = None
    samples = []
    start = tb.cycle
    while link.rx_beat_count < expected and tb.cycle - start < 40 * expected:
        await ClockCycles(dut.clk, 128)
        count = link.rx_beat_count
        if count and first is None:
            first = (tb.cycle, count)
        if first is not None:
            samples.append((tb.cycle, count))
    # Steady state: drop the first and last quarter of the transfer
    total = samples[-1][1] - first[1]
    begin = next(sample for sample in samples if sample[1] - first[1] >= total // 4)
    end = next(sample for sample in samples if sample[1] - first[1] >= 3 * total // 4)
    rate = (end[1] - begin[1]) / (end[0] - begin[0])
    share = rate / LINK_SHARE
    tb.log.info(f"peak cells held by issued pieces on port 0: "
                f"{tb.model.port_models[0].peak_cells} of {tb.build.cells}")
    target_line(tb, f"mrrs_throughput_{mrrs}", f"{100 * share:.1f}% of the link "
                f"({rate:.3f} beats per cycle at 2 us latency)",
                f">= {100 * minimum:.1f}%, budget {100 * budget_share(tb.build, mrrs):.1f}%")
    if share < minimum:
        tb.model.error(f"MRRS {mrrs}: {100 * share:.1f}% of the link")
    await tb.wait_idle(limit=100000)
    await settle_and_check(tb)


@cocotb.test()
async def mrrs_throughput_128(dut):
    await _throughput(dut, 128, FULL_LINK)


@cocotb.test()
async def mrrs_throughput_256(dut):
    await _throughput(dut, 256, FULL_LINK)


@cocotb.test()
async def mrrs_throughput_512(dut):
    await _throughput(dut, 512, FULL_LINK)


@cocotb.test()
async def mrrs_throughput_1024(dut):
    await _throughput(dut, 1024, FULL_LINK)


@cocotb.test()
async def mrrs_throughput_2048(dut):
    await _throughput(dut, 2048, FULL_LINK)


@cocotb.test()
async def mrrs_throughput_4096(dut):
    await _throughput(dut, 4096, FULL_LINK)
