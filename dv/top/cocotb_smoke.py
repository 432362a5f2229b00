"""Short runs for the extreme builds."""

import cocotb

from env.testbench import ecam_address, port_buses

from .common import address_in, new_testbench, settle_and_check, throttle, unthrottle

TEN_BIT_READS = 280


@cocotb.test()
async def smoke(dut):
    tb = await new_testbench(dut, ten_bit_tags=True, mrrs=256)
    rng = tb.random
    largest = tb.build.beat_bytes.bit_length() - 1
    ids = 1 << tb.build.axi_id_bits
    throttle(tb, r_stall=0.2, tx_ready=0.8)
    for port in range(tb.build.ports):
        tb.devices[port].split = "random"
        tb.devices[port].rcb = 128
        tb.read(address_in(port, 0x40), 4, arid=port % ids)
        tb.read(address_in(port, 0x1F08), 4, size=2, arid=(port + 1) % ids, burst=2)
        tb.read(address_in(port, 0x13, low=True), 1, size=largest, arid=port % ids, flush=True)
        tb.read(ecam_address(port_buses(port)[0], 0, 0, 0x3E), 1, size=1, arid=(port + 2) % ids)
    for _ in range(60):
        port = rng.randrange(tb.build.ports)
        tb.read(address_in(port, rng.randrange(0, 0x10000) & ~0x3F), rng.choice([1, 2, 8]),
                arid=rng.randrange(ids))

    # More reads outstanding on one port than tags 0 to 255 can hold
    if tb.build.tags > 256:
        tb.devices[0].latency = 500
        for index in range(TEN_BIT_READS):
            tb.read(address_in(0, 0x20000 + 0x40 * index), 1, arid=index % ids)
    await tb.wait_idle()
    unthrottle(tb)
    high = sum(1 for piece in tb.model.pieces if piece.tag > 255)
    if tb.build.tags > 256 and high == 0:
        tb.model.error(f"no tag above 255 was used for {TEN_BIT_READS} reads outstanding with "
                       f"ten_bit_tags set")
    await settle_and_check(tb)


@cocotb.test()
async def smoke_ten_bit_tags(dut):
    """Enough reads outstanding on one port to use tags above 255."""
    tb = await new_testbench(dut, ten_bit_tags=True)
    tb.devices[0].latency = 1500
    for index in range(min(tb.build.tags, 600)):
        tb.read(address_in(0, 0x40 * index), 1, arid=index % (1 << tb.build.axi_id_bits))
    await tb.wait_idle()
    high = sum(1 for piece in tb.model.pieces if piece.tag > 255)
    tb.log.info(f"{high} pieces used tags above 255")
    if tb.build.tags > 256 and high == 0:
        tb.model.error("no tag above 255 was used with ten_bit_tags set")
    await settle_and_check(tb)
