"""Shared pieces of the host write tests."""

from cocotb.triggers import ClockCycles

from model.registers import CRS_RETRY, CTRL, CTRL_MPS_SHIFT, PRESCALER, port_register

from .common import pause_pattern

MPS_CODES = {128: 0, 256: 1, 512: 2}


async def set_mps(tb, mps, ports=None):
    regs = tb.model.registers
    for port in ports if ports is not None else range(tb.build.ports):
        settings = tb.model.ports[port]
        ctrl = regs._ctrl_value(settings) & ~(0x7 << CTRL_MPS_SHIFT)
        await tb.write_register(port_register(port, CTRL),
                                ctrl | (MPS_CODES[mps] << CTRL_MPS_SHIFT))


async def set_crs_retry(tb, delay, limit, prescaler=None, ports=None):
    for port in ports if ports is not None else range(tb.build.ports):
        await tb.write_register(port_register(port, CRS_RETRY), delay | (limit << 16))
        if prescaler is not None:
            await tb.write_register(port_register(port, PRESCALER), prescaler)


def fault_plan(device):
    """The list of fault kinds the device applies to its requests in arrival order. None,
    or a request past the end of the list, gets a normal answer."""
    plan = []
    device.fault_plan = lambda request, serial: ({"kind": plan[serial]}
                                                 if serial < len(plan) and plan[serial]
                                                 else None)
    return plan


def throttle_writes(tb, w_stall=0.3, b_stall=0.3, aw_stall=0.1):
    seed = tb.seed
    tb.writer.throttle(pause_pattern(seed + 21, aw_stall) if aw_stall else None,
                       pause_pattern(seed + 22, w_stall) if w_stall else None,
                       pause_pattern(seed + 23, b_stall) if b_stall else None)


def unthrottle_writes(tb):
    tb.writer.throttle()


def posted_pending(tb):
    writes = tb.model.writes
    return sum(1 for queue in writes.posted for burst in queue if not burst.sent_all())


async def writes_done(tb, limit=200000):
    """Every B back and every MWr of every burst seen on its link."""
    await tb.writer.wait(limit)
    start = tb.cycle
    while posted_pending(tb):
        await ClockCycles(tb.dut.clk, 16)
        if tb.cycle - start > limit:
            raise AssertionError(f"{posted_pending(tb)} writes still have bytes to send after "
                                 f"{limit} cycles")


async def wait_b(tb, handle, limit=20000):
    """Wait for the B of one burst, failing the test if it does not come."""
    start = tb.cycle
    while not handle.done.is_set():
        await ClockCycles(tb.dut.clk, 8)
        if tb.cycle - start > limit:
            dut = tb.dut
            raise AssertionError(
                f"no B for the write of ID {handle.awid:#x} to {handle.address:#x} in {limit} "
                f"cycles; awready {int(dut.s_axi_awready.value)} wready "
                f"{int(dut.s_axi_wready.value)}, AW accepted {tb.model.writes.aw_count}")


async def settle_writes_and_check(tb, limit=400000):
    await writes_done(tb, limit)
    await tb.wait_idle(limit=limit)
    await tb.check_idle_registers()
    tb.finish()


def every_nth_byte(step, offset=0):
    """Strobe pattern with one byte in every `step` bytes."""
    def pattern(index, lanes):
        mask = 0
        for lane in range(offset, lanes.bit_length(), step):
            mask |= 1 << lane
        return mask
    return pattern


def random_strobes(rng, density):
    def pattern(index, lanes):
        mask = 0
        for lane in range(lanes.bit_length()):
            if rng.random() < density:
                mask |= 1 << lane
        return mask
    return pattern
