"""Peer-to-peer traffic on a build of two ports."""

import cocotb
from cocotb.triggers import ClockCycles

from .cocotb_p2p import (Credits, delivered, finish, peer_address, peer_testbench, read,
                         wait_peer_idle, write)


@cocotb.test()
async def peer_two_ports(dut):
    """Writes and reads between the devices below ports 0 and 1 in both directions, with
    unaligned starts and completions split at random RCB boundaries, while each egress port
    takes a beat in a third of the cycles so that the router's beat buffers fill."""
    # A timeout well beyond the slowed egress, so that no read meets its timeout window
    tb = await peer_testbench(dut, timeout_ticks=400)
    assert tb.build.ports == 2, "the test pairs exactly two ports"
    credits = [Credits(tb, 0), Credits(tb, 1)]
    for port in (0, 1):
        tb.devices[port].split = "random"
        tb.links[port].tx_ready_prob = 0.35
    rng = tb.random
    sizes = (4, 12, 64, 100, 256, 500, 512)
    writes = [0, 0]
    reads = [0, 0]

    # Writes in both directions, each source in its own task so both ingress buffers fill
    async def write_stream(source):
        target = 1 - source
        for index in range(16):
            size = rng.choice(sizes)
            offset = 0x1000 * index + rng.randrange(0, 64, 4)
            data = bytes((source * 97 + index * 7 + byte) & 0xFF for byte in range(size))
            await write(tb, credits[source], source, peer_address(target, offset), data,
                        tag=index)
            writes[source] += 1

    # Reads in both directions, with more bytes outstanding than the beat buffers hold
    async def read_stream(source):
        target = 1 - source
        for tag in range(12):
            length = rng.choice((4, 64, 200, 512, 1024, 2048))
            offset = 0x40000 + 0x1000 * tag + rng.randrange(0, 64, 4)
            await read(tb, credits[source], source, peer_address(target, offset), length,
                       32 + tag)
            reads[source] += 1

    tasks = [cocotb.start_soon(stream(source)) for source in (0, 1)
             for stream in (write_stream, read_stream)]
    for task in tasks:
        await task
    await wait_peer_idle(tb)
    await ClockCycles(dut.clk, 100)
    for source in (0, 1):
        target = 1 - source
        got = len(delivered(tb, target, "posted", source=source))
        if got != writes[source]:
            tb.model.error(f"{got} peer writes of port {source} left port {target}, "
                           f"{writes[source]} expected")
        forwarded = len(delivered(tb, target, "nonposted", source=source))
        if forwarded != reads[source]:
            tb.model.error(f"{forwarded} peer reads of port {source} left port {target}, "
                           f"{reads[source]} expected")
        if not delivered(tb, source, "completion"):
            tb.model.error(f"no peer completion reached port {source}")
    for port in (0, 1):
        tb.links[port].tx_ready_prob = 1.0
    await finish(tb)
