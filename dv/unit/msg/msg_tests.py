"""Unit tests of the message and interrupt unit, against a model written from the interface."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

PERIOD_NS = 10
PINS = 4
IRQ_MSI = 0
IRQ_INTX = 1
IRQ_ERR_COR = 2
IRQ_ERR_NONFATAL = 3
IRQ_ERR_FATAL = 4
IRQ_EVENT = 5
PASSED_KINDS = (IRQ_MSI, IRQ_ERR_COR, IRQ_ERR_NONFATAL, IRQ_ERR_FATAL)
LEVEL_BIT = 1 << 8


class Bench:
    """Per-port message and event queues in front of the unit, and the record stream behind it."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ports = len(dut.msg_valid_i)
        self.cycle = 0
        self.msg_queues = [deque() for _ in range(self.ports)]
        self.event_queues = [deque() for _ in range(self.ports)]
        self.link_up = [True] * self.ports
        self.contained = [False] * self.ports
        self.ready_rate = 1.0
        # Model of the INTx levels
        self.level = [[0] * PINS for _ in range(self.ports)]
        self.records = []
        self.expected = {}
        self.waited = {}
        self.problems = []
        # Offer rule: pin levels after each cycle's hand-overs, the level each pin sent last,
        # the record on offer and the last event hand-over of each port
        self.check_offers = False
        self.history = {}
        self.sent = [0] * PINS
        self.on_offer = None
        self.event_handed = [None] * self.ports

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("msg_valid_i", "msg_kind_i", "msg_requester_i", "msg_address_i",
                     "msg_data_i", "event_valid_i", "event_data_i", "contained_i"):
            getattr(dut, name).value = 0
        dut.link_up_i.value = (1 << self.ports) - 1
        dut.irq_ready_i.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    def error(self, text):
        self.problems.append(f"cycle {self.cycle}: {text}")

    def pin_level(self, pin):
        return int(any(self.level[port][pin] for port in range(self.ports)))

    def pack(self, values, bits):
        word = 0
        for index, value in enumerate(values):
            word |= value << (bits * index)
        return word

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        heads = [queue[0] if queue else None for queue in self.msg_queues]
        events = [queue[0] if queue else None for queue in self.event_queues]
        dut.msg_valid_i.value = self.pack([int(head is not None) for head in heads], 1)
        dut.msg_kind_i.value = self.pack([head[0] if head else 0 for head in heads], 4)
        dut.msg_requester_i.value = self.pack([head[1] if head else 0 for head in heads], 16)
        dut.msg_address_i.value = self.pack([head[2] if head else 0 for head in heads], 64)
        dut.msg_data_i.value = self.pack([head[3] if head else 0 for head in heads], 32)
        dut.event_valid_i.value = self.pack([int(event is not None) for event in events], 1)
        dut.event_data_i.value = self.pack([event if event is not None else 0
                                            for event in events], 32)
        dut.link_up_i.value = self.pack([int(up) for up in self.link_up], 1)
        dut.contained_i.value = self.pack([int(flag) for flag in self.contained], 1)
        ready = self.rng.random() < self.ready_rate
        dut.irq_ready_i.value = int(ready)

        await ReadOnly()
        msg_ready = int(dut.msg_ready_o.value)
        event_ready = int(dut.event_ready_o.value)
        valid = int(dut.irq_valid_o.value)
        record = None
        if valid:
            record = (int(dut.irq_kind_o.value), int(dut.irq_port_o.value),
                      int(dut.irq_requester_o.value), int(dut.irq_address_o.value),
                      int(dut.irq_data_o.value))
        if self.check_offers:
            self.check_offer(record)
        self.on_offer = record if valid and not ready else None
        if valid and ready:
            self.records.append((self.cycle, record))

        # Hand-overs at this edge, and the levels they set
        for port in range(self.ports):
            head = heads[port]
            if head is not None and msg_ready >> port & 1:
                self.msg_queues[port].popleft()
                if head[0] == IRQ_INTX:
                    if self.link_up[port] and not self.contained[port]:
                        self.level[port][head[3] & 3] = int(bool(head[3] & LEVEL_BIT))
                self.waited.pop(("msg", port), None)
            elif head is not None and head[0] == IRQ_INTX:
                self.error(f"INTx message of port {port} not taken at once")
            elif head is not None:
                self.waited[("msg", port)] = self.waited.get(("msg", port), 0) + 1
            if events[port] is not None and event_ready >> port & 1:
                self.event_queues[port].popleft()
                self.event_handed[port] = (self.cycle, events[port])
                self.waited.pop(("event", port), None)
            elif events[port] is not None:
                self.waited[("event", port)] = self.waited.get(("event", port), 0) + 1
            if not self.link_up[port] or self.contained[port]:
                self.level[port] = [0] * PINS
        self.history[self.cycle] = [self.pin_level(pin) for pin in range(PINS)]
        self.history.pop(self.cycle - 4, None)
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    def check_offer(self, record):
        """A record is offered in the cycle after its predecessor was taken or the stream was
        empty. An INTx record then carries its pin's level as set by the hand-overs up to two
        cycles before, and only where that level differs from the one the pin sent last. With
        nothing offered, no pin differs. An event record is handed over in the cycle before it
        is offered and carries the source's fields of that cycle."""
        if self.on_offer is not None:
            if record != self.on_offer:
                self.error(f"record {self.on_offer} changed to {record} while held")
            return
        levels = self.history.get(self.cycle - 2, [0] * PINS)
        if record is None:
            waiting = [pin for pin in range(PINS) if levels[pin] != self.sent[pin]]
            if waiting:
                self.error(f"no record offered while pins {waiting} differ from the level "
                           f"they sent last")
            return
        kind, port, _, _, data = record
        if kind == IRQ_INTX:
            pin = data & 3
            level = int(bool(data & LEVEL_BIT))
            if level != levels[pin] or level == self.sent[pin]:
                self.error(f"INTx record {record} offered with pin {pin} at level "
                           f"{levels[pin]}, sent last {self.sent[pin]}")
            self.sent[pin] = level
        elif kind == IRQ_EVENT:
            if self.event_handed[port] != (self.cycle - 1, data):
                self.error(f"event record {record} offered, last hand-over of port {port} "
                           f"{self.event_handed[port]}")

    def records_of(self, kind):
        return [record for _, record in self.records if record[0] == kind]

    def pin_records(self, pin):
        return [int(bool(record[4] & LEVEL_BIT)) for record in self.records_of(IRQ_INTX)
                if record[4] & 3 == pin]

    def intx(self, port, pin, level):
        self.msg_queues[port].append((IRQ_INTX, self.rng.getrandbits(16), 0,
                                      pin | (LEVEL_BIT if level else 0)))

    def intx_records(self):
        return [(cycle, record) for cycle, record in self.records if record[0] == IRQ_INTX]

    def check_intx_sequence(self):
        """Each pin's records alternate, starting from a rise, and end at the pin's level."""
        last = [0] * PINS
        for _, record in self.intx_records():
            kind, port, requester, address, data = record
            pin = data & 3
            level = int(bool(data & LEVEL_BIT))
            if port or requester or address or data & ~(3 | LEVEL_BIT):
                self.error(f"INTx record with stray fields {record}")
            if level == last[pin]:
                self.error(f"INTx record repeats level {level} of pin {pin}")
            last[pin] = level
        for pin in range(PINS):
            if last[pin] != self.pin_level(pin):
                self.error(f"pin {pin} last sent {last[pin]}, level is {self.pin_level(pin)}")

    def finish(self):
        assert not self.problems, "\n".join(self.problems[:20])


@cocotb.test()
async def intx_aggregation(dut):
    """Levels per port and pin, OR across ports, drops on link down and containment."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng

    # One change at a time with the stream free: exactly one record per change of a pin
    for _ in range(60):
        port = rng.randrange(bench.ports)
        pin = rng.randrange(PINS)
        before = bench.pin_level(pin)
        sent = len(bench.intx_records())
        bench.intx(port, pin, rng.random() < 0.6)
        await bench.idle(6)
        after = bench.pin_level(pin)
        records = bench.intx_records()[sent:]
        if after == before and records:
            bench.error(f"record {records} without a change of pin {pin}")
        if after != before:
            if len(records) != 1:
                bench.error(f"pin {pin} changed to {after} with {len(records)} records")
            elif records[0][1][4] != (pin | (LEVEL_BIT if after else 0)):
                bench.error(f"record {records[0]} for pin {pin} at level {after}")

    # Link down and containment drop a port's levels
    for port in range(bench.ports):
        for pin in range(PINS):
            bench.intx(port, pin, True)
    await bench.idle(20)
    down = 1 % bench.ports
    held = 2 % bench.ports
    bench.link_up[down] = False
    bench.contained[held] = True
    await bench.idle(10)
    bench.check_intx_sequence()
    bench.intx(down, 0, True)
    bench.intx(held, 3, True)
    await bench.idle(10)
    for port in (down, held):
        if any(bench.level[port]):
            bench.error(f"port {port} holds a level while down or contained")
    bench.link_up[down] = True
    bench.contained[held] = False
    bench.check_intx_sequence()

    # Random traffic with the record stream held back
    bench.ready_rate = 0.2
    for _ in range(1500):
        if rng.random() < 0.3:
            bench.intx(rng.randrange(bench.ports), rng.randrange(PINS), rng.random() < 0.5)
        if rng.random() < 0.02:
            port = rng.randrange(bench.ports)
            bench.link_up[port] = not bench.link_up[port]
        if rng.random() < 0.02:
            port = rng.randrange(bench.ports)
            bench.contained[port] = not bench.contained[port]
        await bench.tick()
    bench.ready_rate = 1.0
    await bench.idle(30)
    bench.check_intx_sequence()
    dut._log.info(f"{len(bench.intx_records())} INTx records")
    bench.finish()


@cocotb.test()
async def record_backpressure(dut):
    """Every message and event record leaves once, in order per source, and no source starves."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    expected = {}
    for port in range(bench.ports):
        for index in range(80):
            kind = rng.choice(PASSED_KINDS)
            record = (kind, rng.getrandbits(16), rng.getrandbits(64) if kind == IRQ_MSI else 0,
                      rng.getrandbits(32))
            bench.msg_queues[port].append(record)
            expected.setdefault(("msg", port), []).append((kind, port, record[1], record[2],
                                                           record[3]))
            if index % 2 == 0:
                data = rng.getrandbits(17)
                bench.event_queues[port].append(data)
                expected.setdefault(("event", port), []).append((IRQ_EVENT, port, 0, 0, data))
    bench.ready_rate = 0.6
    limit = 2 * bench.ports
    for _ in range(3000):
        await bench.tick()
        for key, waited in bench.waited.items():
            if waited > limit / bench.ready_rate + 40:
                bench.error(f"{key} waited {waited} cycles")
                bench.waited[key] = 0
        if not any(bench.msg_queues) and not any(bench.event_queues):
            break
    await bench.idle(10)

    seen = {}
    for _, record in bench.records:
        key = ("event" if record[0] == IRQ_EVENT else "msg", record[1])
        seen.setdefault(key, []).append(record)
    for key, records in expected.items():
        if seen.get(key, []) != records:
            got = seen.get(key, [])
            bench.error(f"{key}: {len(got)} records of {len(records)}, first difference "
                        f"{next((pair for pair in zip(got, records) if pair[0] != pair[1]), None)}")

    # With every source busy and the stream free, no source waits for more than one round
    for port in range(bench.ports):
        for _ in range(20):
            bench.msg_queues[port].append((IRQ_MSI, 1, 2, 3))
            bench.event_queues[port].append(4)
    bench.ready_rate = 1.0
    bench.records = []
    for _ in range(2 * bench.ports * 20):
        await bench.tick()
    order = [("event" if record[0] == IRQ_EVENT else "msg", record[1])
             for _, record in bench.records]
    for start in range(0, len(order) - limit, limit):
        window = order[start:start + limit]
        if len(set(window)) != limit:
            bench.error(f"records {start} to {start + limit} are not one round: {window}")
            break
    bench.finish()


@cocotb.test()
async def intx_held_stream(dut):
    """INTx records take their level when they are offered. Changes behind a held record
    merge, and a pin that is back at the level it sent last sends nothing."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    bench.check_offers = True
    other = 1 % bench.ports

    # INTB on offer, INTA rises and falls behind it
    bench.ready_rate = 0.0
    bench.intx(0, 1, True)
    await bench.idle(4)
    bench.intx(other, 0, True)
    await bench.idle(3)
    bench.intx(other, 0, False)
    await bench.idle(6)
    bench.ready_rate = 1.0
    await bench.idle(6)
    if bench.pin_records(0) or bench.pin_records(1) != [1]:
        bench.error(f"INTA {bench.pin_records(0)} and INTB {bench.pin_records(1)}, "
                    f"expected none and [1]")

    # INTB falls and is offered, then rises and falls again behind its own record
    bench.ready_rate = 0.0
    bench.intx(0, 1, False)
    await bench.idle(4)
    bench.intx(0, 1, True)
    await bench.idle(3)
    bench.intx(0, 1, False)
    await bench.idle(6)
    bench.ready_rate = 1.0
    await bench.idle(6)
    if bench.pin_records(1) != [1, 0]:
        bench.error(f"INTB {bench.pin_records(1)}, expected [1, 0]")

    # Stream empty when INTA rises: its record is offered at once, so the fall follows it
    bench.ready_rate = 0.0
    bench.intx(other, 0, True)
    await bench.idle(4)
    bench.intx(other, 0, False)
    await bench.idle(6)
    bench.ready_rate = 1.0
    await bench.idle(6)
    if bench.pin_records(0) != [1, 0]:
        bench.error(f"INTA {bench.pin_records(0)}, expected [1, 0]")

    # An MSI record on offer, INTC rises and falls behind it
    bench.ready_rate = 0.0
    bench.msg_queues[0].append((IRQ_MSI, 0x0100, 0xFEE0_0000, 0x42))
    await bench.idle(4)
    bench.intx(other, 2, True)
    await bench.idle(2)
    bench.intx(other, 2, False)
    await bench.idle(6)
    bench.ready_rate = 1.0
    await bench.idle(6)
    if bench.pin_records(2) or len(bench.records_of(IRQ_MSI)) != 1:
        bench.error(f"INTC {bench.pin_records(2)} and {len(bench.records_of(IRQ_MSI))} MSI "
                    f"records, expected none and 1")

    # Random levels and MSI records with the stream held back
    bench.ready_rate = 0.3
    for _ in range(2000):
        if rng.random() < 0.3:
            bench.intx(rng.randrange(bench.ports), rng.randrange(PINS), rng.random() < 0.5)
        if rng.random() < 0.05:
            bench.msg_queues[rng.randrange(bench.ports)].append(
                (IRQ_MSI, rng.getrandbits(16), rng.getrandbits(64), rng.getrandbits(32)))
        if rng.random() < 0.01:
            port = rng.randrange(bench.ports)
            bench.contained[port] = not bench.contained[port]
        await bench.tick()
    bench.ready_rate = 1.0
    await bench.idle(40)
    bench.check_intx_sequence()
    dut._log.info(f"{len(bench.records_of(IRQ_INTX))} INTx records")
    bench.finish()


@cocotb.test()
async def event_fields_at_offer(dut):
    """An event record is handed over in the cycle before it is offered and carries the event
    source's fields of that cycle, so a state that changes while the record waits behind a
    held one leaves once, with the new state."""
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    rng = bench.rng
    bench.check_offers = True
    port = 1 % bench.ports
    flushing = 1 << 16 | 1
    contained = 1 << 16 | 2

    # An MSI record on offer, then a containment record whose state moves on while it waits
    bench.ready_rate = 0.0
    bench.msg_queues[0].append((IRQ_MSI, 0x0100, 0xFEE0_0000, 0x42))
    await bench.idle(4)
    bench.event_queues[port].append(flushing)
    await bench.idle(6)
    if bench.event_queues[port]:
        bench.event_queues[port][0] = contained
    await bench.idle(6)
    bench.ready_rate = 1.0
    await bench.idle(6)
    events = bench.records_of(IRQ_EVENT)
    if events != [(IRQ_EVENT, port, 0, 0, contained)]:
        bench.error(f"event records {events}, expected one from port {port} with data "
                    f"{contained:#x}")
    bench.finish()

    # Random events whose low bits change while they wait
    bench.ready_rate = 0.3
    for _ in range(1500):
        for source in range(bench.ports):
            queue = bench.event_queues[source]
            if rng.random() < 0.1:
                queue.append(rng.getrandbits(17))
            if queue and rng.random() < 0.2:
                live = 0x3 if queue[0] >> 16 & 1 else 0x300
                queue[0] = (queue[0] & ~live) | (rng.getrandbits(10) & live)
            if rng.random() < 0.05:
                bench.msg_queues[source].append((IRQ_ERR_COR, rng.getrandbits(16), 0, 0))
        await bench.tick()
    bench.ready_rate = 1.0
    for _ in range(4000):
        if not any(bench.event_queues) and not any(bench.msg_queues):
            break
        await bench.tick()
    await bench.idle(4)
    if any(bench.event_queues) or any(bench.msg_queues):
        bench.error("records left waiting")
    bench.finish()
