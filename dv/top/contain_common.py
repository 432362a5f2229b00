"""Shared steps of the containment and error record tests."""

import cocotb
from cocotb.triggers import ClockCycles

from model.containment import GRACE
from model.errors import (CONTAIN_CTRL, CONTAIN_FATAL_MSG, CONTAIN_NONFATAL_MSG,
                          CONTAIN_RELEASE, CONTAIN_STATE_IRQ, CONTAIN_STATUS, CONTAIN_TRIGGER, ERR_FIRST,
                          ERR_FIRST_VALID, ERR_IRQ_ENABLE, ERR_STATUS, KIND_MASK,
                          STATE_CONTAINED, error_register)

from .common import address_in


def message_bits(tb, port):
    block = tb.model.containment.blocks[port]
    return ((CONTAIN_FATAL_MSG if block.fatal_msg else 0)
            | (CONTAIN_NONFATAL_MSG if block.nonfatal_msg else 0)
            | (CONTAIN_STATE_IRQ if block.state_irq else 0))


async def trigger(tb, port):
    """Software trigger; returns the cycle its APB write completed."""
    await tb.write_register(error_register(port, CONTAIN_CTRL),
                            CONTAIN_TRIGGER | message_bits(tb, port))
    return tb.cycle


async def request_release(tb, port):
    await tb.write_register(error_register(port, CONTAIN_CTRL),
                            CONTAIN_RELEASE | message_bits(tb, port))
    return tb.cycle


async def read_state(tb, port):
    return await tb.read_register(error_register(port, CONTAIN_STATUS)) & 3


async def wait_contained(tb, port, limit=20000):
    """Poll CONTAIN_STATUS until the flush has finished."""
    start = tb.cycle
    while tb.cycle - start < limit:
        if await read_state(tb, port) == STATE_CONTAINED:
            return True
        await ClockCycles(tb.dut.clk, 32)
    tb.model.error(f"port {port}: CONTAIN_STATUS not contained {limit} cycles after the "
                   f"trigger")
    return False


async def wait_released(tb, port, limit=20000):
    """Wait until link_disable_o has fallen and the link is up again with fresh credits."""
    follower = tb.followers[port]
    start = tb.cycle
    while tb.cycle - start < limit:
        if tb.model.containment.current(port) is None and tb.links[port].link_up:
            await ClockCycles(tb.dut.clk, 8)
            return True
        await ClockCycles(tb.dut.clk, 4)
    tb.model.error(f"port {port}: not released {limit} cycles after the release write "
                   f"(link_disable_o falls at {follower.falls})")
    return False


async def contain_and_release(tb, port, settle=400):
    await trigger(tb, port)
    await wait_contained(tb, port)
    await ClockCycles(tb.dut.clk, settle)
    await request_release(tb, port)
    await wait_released(tb, port)


async def enable_records(tb, port, mask=KIND_MASK):
    await tb.write_register(error_register(port, ERR_IRQ_ENABLE), mask)


async def clear_errors(tb, port):
    await tb.write_register(error_register(port, ERR_STATUS), KIND_MASK)
    await tb.write_register(error_register(port, ERR_FIRST), ERR_FIRST_VALID)


async def check_error_block(tb, ports=None):
    """Read every register of the error blocks and compare with the model."""
    regs = tb.model.registers
    for address in regs.error_addresses():
        port = (address - 0x3000) // 0x100
        if ports is not None and port not in ports:
            continue
        value = await tb.read_register(address)
        if (address & 0xFF) == ERR_FIRST and value & ERR_FIRST_VALID:
            headers = [await tb.read_register(address + 4 + 4 * word) for word in range(4)]
            tb.model.containment.blocks[port].settle_first(value, headers)


def check_records(tb):
    for problem in tb.model.containment.check_records(tb.irq.records):
        tb.model.error(problem)


def answer_report(tb):
    answers = tb.model.containment.answer_times()
    if not answers:
        return None, None, 0
    worst = max(answers, key=lambda item: item[1])
    margin = min(limit - elapsed for _, elapsed, limit in answers)
    return worst, margin, len(answers)


class Traffic:
    """Endless reads on a set of ports until stopped, each answered before the next batch."""

    def __init__(self, tb, ports, beats=4, batch=8, first_id=0x40, stride=0x400,
                 base=0x400000):
        self.tb = tb
        self.ports = list(ports)
        self.beats = beats
        self.batch = batch
        self.first_id = first_id
        self.stride = stride
        self.base = base
        self.stop = False
        self.done = 0
        self.tasks = []

    async def _lane(self, port, lane):
        index = 0
        while not self.stop:
            events = []
            for _ in range(self.batch):
                offset = self.base + (0x100000 * lane) + self.stride * (index % 2048)
                events.append(self.tb.read(address_in(port, offset), self.beats,
                                           arid=self.first_id + 8 * port + lane))
                index += 1
            for event in events:
                await event.wait()
                self.done += 1

    def start(self, lanes=2):
        for port in self.ports:
            for lane in range(lanes):
                self.tasks.append(cocotb.start_soon(self._lane(port, lane)))
        return self

    async def finish(self):
        self.stop = True
        for task in self.tasks:
            await task


def grace():
    return GRACE


# A test stops once this many mismatches are logged, because a block that does not contain at
# all fails every later step the same way.
ERROR_LIMIT = 400


async def wait_for(tb, condition, limit, what):
    """Wait until condition() holds; a wait past the limit is a failure, never a hang."""
    start = tb.cycle
    while not condition():
        if len(tb.model.errors) > ERROR_LIMIT:
            raise AssertionError(f"{len(tb.model.errors)} mismatches while waiting for {what}, "
                                 f"first: {tb.model.errors[0]}")
        if tb.cycle - start > limit:
            tb.model.error(f"cycle {tb.cycle}: {what} did not happen within {limit} cycles")
            return False
        await ClockCycles(tb.dut.clk, 4)
    return True


async def wait_events(tb, events, limit=60000):
    return await wait_for(tb, lambda: all(event.is_set() for event in events), limit,
                          f"answers to {len(events)} reads")


async def wait_tasks(tb, tasks, limit=60000):
    return await wait_for(tb, lambda: all(task.done() for task in tasks), limit,
                          f"{len(tasks)} host transfers")


async def credit_stall_trigger(tb, port, limit):
    """The second read of a port granted one NP header credit becomes the queue head when its
    AR is accepted, and CREDIT_STALL cycles later the stall is a fatal error."""
    await wait_for(tb, lambda: sum(1 for piece in tb.model.pieces if piece.port == port) >= 2,
                   10000, f"two reads accepted for port {port}")
    head = [piece for piece in tb.model.pieces if piece.port == port][1]
    due = head.ar.cycle + limit
    if tb.cycle < due:
        await ClockCycles(tb.dut.clk, due - tb.cycle)
    tb.model.containment.occur(port, "CREDIT_STALL", tb.cycle)


def hold(channel):
    """Stall a cocotbext-axi channel until resume()."""
    channel.set_pause_generator(iter(lambda: True, None))


def resume(channel):
    """Clearing a pause generator leaves the channel in its last state, so unpause it too."""
    channel.clear_pause_generator()
    channel.pause = False
