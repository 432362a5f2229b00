"""Host front end and register block tests."""

import collections
import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from host_env import (
    DECERR, EVENTS, P_BUS, P_CELLS, P_COUNTER, P_CRS_RETRY, P_CTRL, P_PRESCALER,
    P_REQUESTER_ID, P_STATUS, P_TAG_LIMIT, P_TAGS_OUT, P_TIMEOUT, P_WIN0_BASE_HI,
    P_WIN0_BASE_LO, P_WIN0_LIMIT_HI, P_WIN0_LIMIT_LO, P_WIN1_BASE_HI, P_WIN1_BASE_LO,
    P_WIN1_LIMIT_HI, P_WIN1_LIMIT_LO, PORT_BASE, PORT_STRIDE, REG_BUILD0, REG_BUILD1,
    REG_BUILD2, REG_DECODE_ERRORS, REG_ECAM_BASE_HI, REG_ECAM_BASE_LO, REG_ECAM_CTRL, REG_ID, REQ_CFG0, REQ_CFG1,
    REQ_LOCAL, REQ_MEM, SLVERR, LOCAL, OKAY, Ar, Aw, HostEnv, port_reg,
)
from host_env import P_ORDER_WEIGHT, P_STATISTIC, STATISTICS, stats_word

SEED = int(os.environ.get("TCL_SEED", "1"))


async def setup(dut, seed_offset):
    env = HostEnv(dut, SEED * 1000 + seed_offset)
    await env.start()
    return env


def ecam_addr(base, bus, device=0, function=0, offset=0):
    return base | (bus << 20) | (device << 15) | (function << 12) | offset


@cocotb.test()
async def test_decode(dut):
    """Every window edge, ECAM bus range and local answer goes where the map says."""
    env = await setup(dut, 1)
    env.r_ready_chance = 0.6
    for model in env.ports:
        model.ready_chance = 0.7
    await env.standard_map()

    # Port 1 window 1 stays disabled, so its range answers DECERR
    await env.set_ctrl(1, 0x201)
    ports = env.build.ports
    arid = 0
    reads = []
    for port in range(ports):
        for base, limit, enable in env.decoder.win[port]:
            for addr in (base, base + 0x40, limit - 0xFFF, limit - 0x3F, base - 0x1000,
                         limit + 1):
                reads.append((addr, random.Random(addr).randint(0, 15)))
    ecam = env.decoder.ecam_base
    full_size = (env.build.data_bits // 8).bit_length() - 1
    reads = [(addr, length, full_size) for addr, length in reads]
    for bus in range(0, 12):
        for offset, size in ((0x0, 2), (0x2, 1), (0x10, 2), (0x3E, 1), (0x3F, 0)):
            reads.append((ecam_addr(ecam, bus, 3, 1, offset), 0, size))
    for addr in (0, 0xDFFF_FFFF, 0xF000_0000, 0xFFFF_FFFF_FFFF_F000):
        reads.append((addr, 3, 2))
    for addr, length, size in reads:
        env.send(Ar(arid % 16, addr & ((1 << 64) - 1), length, size=size))
        arid += 1

    # ECAM shapes that answer SLVERR, and a flush read to a window
    env.send(Ar(1, ecam_addr(ecam, 1), 1))
    env.send(Ar(2, ecam_addr(ecam, 1), 0, size=3))
    env.send(Ar(3, ecam_addr(ecam, 2), 0, flush=1))
    env.send(Ar(4, 0x1_0000_0100, 0, flush=1))
    await env.drain()

    # Each kind was reached
    seen = set()
    for model in env.ports:
        for req in model.taken:
            seen.add(req["kind"])
    for kind in (REQ_MEM, REQ_CFG0, REQ_CFG1):
        assert kind in seen, f"no read of kind {kind} reached a port"
    resps = {(beat[3]) for beat in env.r_beats if beat[2]["port"] == -1}
    assert {DECERR, SLVERR} <= resps, f"local answers seen: {resps}"
    env.finish()


@cocotb.test()
async def test_local_beats(dut):
    """Local answers carry len+1 beats with RLAST on the last, under R backpressure."""
    env = await setup(dut, 2)
    env.r_ready_chance = 0.5
    await env.set_ecam(0xE000_0000)
    lengths = [0, 1, 2, 7, 15, 255, 3, 0]
    for index, length in enumerate(lengths):
        env.send(Ar(index, 0x4000_0000 + index * 0x1000, length))
    env.send(Ar(9, ecam_addr(0xE000_0000, 4), 5))
    await env.drain()
    counts = {}
    for _, rid, _, resp, last in env.r_beats:
        counts[rid] = counts.get(rid, 0) + 1
        if last:
            want = lengths[rid] + 1 if rid < len(lengths) else 6
            assert counts[rid] == want, f"ID {rid} got {counts[rid]} beats, expected {want}"
    assert len(env.r_beats) == sum(lengths) + len(lengths) + 6

    # One decode error per locally answered read, cleared by a write
    value, slverr = await env.read(REG_DECODE_ERRORS)
    assert (value, slverr) == (len(lengths) + 1, 0), f"DECODE_ERRORS reads {value}"
    assert await env.write(REG_DECODE_ERRORS, 0x1234) == 0
    value, _ = await env.read(REG_DECODE_ERRORS)
    assert value == 0, f"DECODE_ERRORS after a write reads {value}"
    env.finish()


@cocotb.test()
async def test_per_id_rule(dut):
    """An ID waits for its reads to drain before it reaches another target."""
    env = await setup(dut, 3)
    await env.standard_map()
    port0, port1, port2 = env.ports[0], env.ports[1], env.ports[2]
    port0.hold = True
    first = env.send(Ar(5, 0x1_0000_0000, 3))
    same = env.send(Ar(5, 0x1_0000_1000, 1))
    other_target = env.send(Ar(5, 0x1_1000_0000, 0))
    behind = env.send(Ar(6, 0x1_2000_0000, 0))
    await ClockCycles(dut.clk_i, 60)
    assert [r["addr"] for r in port0.taken] == [first.addr, same.addr], "same target must pass"
    assert not port1.taken, "second target reached while the first was outstanding"
    assert [r["addr"] for r in port2.taken] == [behind.addr], \
        "a read of another ID waited behind the held read"
    port0.hold = False
    await env.drain()
    rlast = env.rlast_cycles[5][1]
    assert port1.accept_cycles[0] > rlast, "port 1 took the read before the RLAST"
    assert port2.accept_cycles[0] < port1.accept_cycles[0], "read of another ID waited"
    assert [r["addr"] for r in port1.taken] == [other_target.addr]
    assert [r["addr"] for r in port2.taken] == [behind.addr]

    # Local answers count as a target too
    port2.hold = True
    env.send(Ar(7, 0x1_2000_0000, 0))
    env.send(Ar(7, 0x40, 0))
    await ClockCycles(dut.clk_i, 40)
    assert not any(beat[1] == 7 for beat in env.r_beats), "local answer passed an open read"
    port2.hold = False
    await env.drain()
    env.finish()


def round_robin_order(queues, urgent, pointer=0):
    """Tag order of a round-robin merge, urgent sources first, all sources always valid."""
    order = []
    queues = [list(q) for q in queues]
    count = len(queues)
    while any(queues):
        pool = [s for s in range(count) if queues[s] and urgent[s]]
        if not pool:
            pool = [s for s in range(count) if queues[s]]
        pick = next((s for s in pool if s >= pointer), pool[0])
        order.append((pick, queues[pick].pop(0)))
        pointer = (pick + 1) % count
    return order


async def merge_run(env, urgent):
    ports = env.build.ports
    for model in env.ports:
        model.hold = True
        model.max_tag_beats = 3
        model.urgent = urgent[model.port]
    for port in range(ports):
        for index in range(3):
            env.send(Ar(16 + port, 0x1_0000_0000 + port * 0x1000_0000 + index * 0x1000,
                        2 + index * 2))
    for _ in range(200):
        await RisingEdge(env.dut.clk_i)
        if all(len(m.taken) == 3 for m in env.ports):
            break
    await ClockCycles(env.dut.clk_i, 4)
    for model in env.ports:
        while model.pending:
            model.queue_tags(model.pending.popleft())
    queues = [[serial for _, serial, _, _ in model.tags] for model in env.ports]
    start = len(env.r_beats)
    first_cycle = env.cycle
    for model in env.ports:
        model.hold = False
    await env.drain()
    beats = env.r_beats[start:]
    order = []
    for _, _, beat, _, _ in beats:
        key = (beat["port"], beat["tag"])
        if not order or order[-1] != key:
            order.append(key)
    return queues, order, beats, first_cycle


@cocotb.test()
async def test_merge_round_robin(dut):
    """Whole tags round-robin with no idle cycle between them."""
    env = await setup(dut, 4)
    await env.standard_map()
    urgent = [0] * env.build.ports
    queues, order, beats, _ = await merge_run(env, urgent)
    assert order == round_robin_order(queues, urgent + [0]), f"tag order {order}"
    cycles = [cycle for cycle, *_ in beats]
    gaps = [b - a for a, b in zip(cycles, cycles[1:]) if b - a != 1]
    assert not gaps, f"idle cycles between beats: {gaps}"
    env.finish()


@cocotb.test()
async def test_merge_urgent(dut):
    """An urgent port takes the next tag boundary and keeps R until it runs dry."""
    env = await setup(dut, 5)
    await env.standard_map()
    urgent = [0] * env.build.ports
    urgent[min(2, env.build.ports - 1)] = 1
    queues, order, beats, _ = await merge_run(env, urgent)
    assert order == round_robin_order(queues, urgent + [0]), f"tag order {order}"
    cycles = [cycle for cycle, *_ in beats]
    assert cycles[-1] - cycles[0] == len(cycles) - 1, "idle cycles between beats"
    env.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads to every target, random tags, backpressure everywhere, then a reset."""
    env = await setup(dut, 6)
    await env.standard_map()
    rng = random.Random(SEED * 77)
    env.ar_valid_chance = 0.7
    env.r_ready_chance = 0.6
    for model in env.ports:
        model.ready_chance = 0.5
        model.valid_chance = 0.8
        model.max_tag_beats = 5
    ecam = env.decoder.ecam_base
    targets = []
    for port in range(env.build.ports):
        for base, limit, enable in env.decoder.win[port]:
            targets.append((base, limit))
    full_size = (env.build.data_bits // 8).bit_length() - 1
    for index in range(400):
        choice = rng.random()
        if choice < 0.7:
            base, limit = rng.choice(targets)
            addr = rng.randrange(base, limit + 1) & ~0x3F
            ar = Ar(rng.randrange(6), addr, rng.randrange(16), size=full_size)
        elif choice < 0.85:
            ar = Ar(rng.randrange(6), ecam_addr(ecam, rng.randrange(12), offset=rng.randrange(64)), 0,
                    size=rng.randrange(3))
        else:
            ar = Ar(rng.randrange(6), rng.randrange(1 << 32) & ~0xFFF, rng.randrange(8))
        if index % 25 == 0:
            for model in env.ports:
                model.urgent = int(rng.random() < 0.3)
        env.send(ar)
    await env.drain(40000)
    env.finish()

    # Reset in mid-traffic, then a read in the first cycle after reset
    for index in range(40):
        env.send(Ar(index % 4, 0x1_0000_0000 + index * 0x1000, 7))
    await ClockCycles(dut.clk_i, 30)
    await env.reset()
    value, slverr = await env.read(port_reg(0, P_CTRL))
    assert (value, slverr) == (0x200, 0), f"CTRL after reset {value:#x}"
    await env.standard_map()
    env.send(Ar(1, 0x1_0000_0040, 3))
    env.send(Ar(2, 0x40, 0))
    await env.drain()
    env.finish()


def port_reset_values(port):
    return {
        P_WIN0_BASE_LO: 0, P_WIN0_BASE_HI: 0, P_WIN0_LIMIT_LO: 0xFFF, P_WIN0_LIMIT_HI: 0,
        P_WIN1_BASE_LO: 0, P_WIN1_BASE_HI: 0, P_WIN1_LIMIT_LO: 0xFFF, P_WIN1_LIMIT_HI: 0,
        P_CTRL: 0x200, P_REQUESTER_ID: port << 3, P_BUS: 0, P_TAG_LIMIT: 0, P_TIMEOUT: 5000,
        P_PRESCALER: 5330, P_CRS_RETRY: (8 << 16) | 100,
    }


PORT_MASKS = {
    P_WIN0_BASE_LO: 0xFFFFF000, P_WIN0_BASE_HI: 0xFFFFFFFF, P_WIN0_LIMIT_LO: 0xFFFFF000,
    P_WIN0_LIMIT_HI: 0xFFFFFFFF, P_WIN1_BASE_LO: 0xFFFFF000, P_WIN1_BASE_HI: 0xFFFFFFFF,
    P_WIN1_LIMIT_LO: 0xFFFFF000, P_WIN1_LIMIT_HI: 0xFFFFFFFF, P_CTRL: 0x773F,
    P_REQUESTER_ID: 0xFFFF, P_BUS: 0xFFFF, P_TAG_LIMIT: 0x7FF, P_TIMEOUT: 0xFFFF,
    P_PRESCALER: 0xFFFFFF, P_CRS_RETRY: 0xFFFFFF,
}


def legalize(offset, value):
    if offset == P_CTRL:
        if (value >> 8) & 7 > 5:
            value = (value & ~0x700) | (5 << 8)
        if (value >> 12) & 7 > 2:
            value = (value & ~0x7000) | (2 << 12)
    return value


def header_defines():
    """Offsets and masks as the software header gives them."""
    path = Path(__file__).resolve().parents[3] / "sw" / "include" / "tcl_rc_regs.h"
    values = {}
    for match in re.finditer(r"#define\s+TCL_RC_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u", path.read_text()):
        values[match.group(1)] = int(match.group(2), 0)
    return values


@cocotb.test()
async def test_registers(dut):
    """Reset values, masks, strobes, read-only fields, counters and PSLVERR."""
    env = await setup(dut, 7)
    build = env.build
    ports = build.ports

    # The software header agrees with the map used here
    header = header_defines()
    for name, value in (("ID", REG_ID), ("BUILD0", REG_BUILD0), ("BUILD1", REG_BUILD1),
                        ("BUILD2", REG_BUILD2), ("ECAM_CTRL", REG_ECAM_CTRL),
                        ("ECAM_BASE_LO", REG_ECAM_BASE_LO), ("ECAM_BASE_HI", REG_ECAM_BASE_HI),
                        ("DECODE_ERRORS", REG_DECODE_ERRORS), ("PORT_BASE", PORT_BASE),
                        ("PORT_STRIDE", PORT_STRIDE), ("WIN0_BASE_LO", P_WIN0_BASE_LO),
                        ("WIN1_LIMIT_HI", P_WIN1_LIMIT_HI), ("CTRL", P_CTRL),
                        ("REQUESTER_ID", P_REQUESTER_ID), ("BUS", P_BUS),
                        ("TAG_LIMIT", P_TAG_LIMIT), ("TIMEOUT", P_TIMEOUT),
                        ("PRESCALER", P_PRESCALER), ("CRS_RETRY", P_CRS_RETRY),
                        ("STATUS", P_STATUS), ("CELLS", P_CELLS), ("TAGS_OUT", P_TAGS_OUT),
                        ("CNT_TIMEOUT", P_COUNTER), ("TIMEOUT_RESET", 5000),
                        ("PRESCALER_RESET", 5330), ("CTRL_RESET", 0x200), ("ID_VALUE", 0x54435243),
                        ("TAG_LIMIT_MASK", PORT_MASKS[P_TAG_LIMIT]),
                        ("PRESCALER_MASK", PORT_MASKS[P_PRESCALER])):
        assert header.get(name) == value, f"header TCL_RC_{name} is {header.get(name)}, want {value:#x}"
    for index, event in enumerate(EVENTS):
        name = "CNT_" + event.upper()
        assert header.get(name) == P_COUNTER + 4 * index, f"header TCL_RC_{name}"

    # Identification and build
    expect = {
        REG_ID: 0x54435243,
        REG_BUILD0: (build.data_bits << 16) | ports,
        REG_BUILD1: (64 << 16) | int(os.environ.get("TCL_TAGS", "256")),
        REG_BUILD2: (32 << 8) | build.id_bits,
        REG_ECAM_CTRL: 0, REG_ECAM_BASE_LO: 0, REG_ECAM_BASE_HI: 0, REG_DECODE_ERRORS: 0,
    }
    for addr, want in expect.items():
        value, slverr = await env.read(addr)
        assert (value, slverr) == (want, 0), f"{addr:#06x} read {value:#x}/{slverr}, want {want:#x}"
    for port in range(ports):
        for offset, want in port_reset_values(port).items():
            value, slverr = await env.read(port_reg(port, offset))
            assert (value, slverr) == (want, 0), \
                f"port {port} {offset:#04x} reset {value:#x}/{slverr}, want {want:#x}"

    # Writable bits, legal codes and byte strobes
    rng = random.Random(SEED * 5)
    shadow = {port: port_reset_values(port) for port in range(ports)}
    for _ in range(60):
        port = rng.randrange(ports)
        offset = rng.choice(list(PORT_MASKS))
        data = rng.getrandbits(32)
        strb = rng.choice([0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x0])
        assert await env.write(port_reg(port, offset), data, strb) == 0
        mask = PORT_MASKS[offset]
        for lane in range(4):
            if not (strb >> lane) & 1:
                mask &= ~(0xFF << (8 * lane))
        old = shadow[port][offset]
        shadow[port][offset] = legalize(offset, (old & ~mask) | (data & mask))
        value, slverr = await env.read(port_reg(port, offset))
        assert (value, slverr) == (shadow[port][offset], 0), \
            f"port {port} {offset:#04x} wrote {data:#x}/{strb:#x} read {value:#x}, want {shadow[port][offset]:#x}"
    for data, want in ((0x7700, 0x2500), (0x0500, 0x0500), (0x2600, 0x2500), (0x6000, 0x2000)):
        await env.write(port_reg(0, P_CTRL), data)
        value, _ = await env.read(port_reg(0, P_CTRL))
        assert value == want, f"CTRL wrote {data:#x} read {value:#x} want {want:#x}"

    # ECAM registers
    await env.write(REG_ECAM_BASE_LO, 0xFFFF_FFFF)
    await env.write(REG_ECAM_BASE_HI, 0x1234_5678)
    await env.write(REG_ECAM_CTRL, 0xFFFF_FFFF)
    for addr, want in ((REG_ECAM_BASE_LO, 0xF000_0000), (REG_ECAM_BASE_HI, 0x1234_5678),
                       (REG_ECAM_CTRL, 1)):
        value, _ = await env.read(addr)
        assert value == want, f"{addr:#06x} read {value:#x} want {want:#x}"

    # Read-only registers ignore writes
    for addr in (REG_ID, REG_BUILD0, port_reg(0, P_STATUS)):
        before, _ = await env.read(addr)
        assert await env.write(addr, 0xA5A5_A5A5) == 0
        after, _ = await env.read(addr)
        assert before == after, f"read-only {addr:#06x} changed"

    # Gauges
    for port in range(ports):
        free, reserved, outstanding, link_up, contained = 1000 - port, 24 + port, 17 + port, port & 1, 1
        env.status[port] = ((free << 26) | (reserved << 13) | (outstanding << 2) | (link_up << 1)
                            | contained)
    await ClockCycles(dut.clk_i, 2)
    for port in range(ports):
        value, _ = await env.read(port_reg(port, P_CELLS))
        assert value == ((24 + port) << 16) | (1000 - port), f"CELLS {value:#x}"
        value, _ = await env.read(port_reg(port, P_TAGS_OUT))
        assert value == 17 + port, f"TAGS_OUT {value:#x}"
        value, _ = await env.read(port_reg(port, P_STATUS))
        assert value == (1 << 1) | (port & 1), f"STATUS {value:#x}"

    # Event counters
    counts = {(port, index): 0 for port in range(ports) for index in range(len(EVENTS))}
    for _ in range(200):
        for port in range(ports):
            pulses = rng.getrandbits(len(EVENTS))
            env.event_pulses[port].append(pulses)
            for index in range(len(EVENTS)):
                if (pulses >> (len(EVENTS) - 1 - index)) & 1:
                    counts[(port, index)] += 1
    await ClockCycles(dut.clk_i, 205)
    for port in range(ports):
        for index in range(len(EVENTS)):
            value, _ = await env.read(port_reg(port, P_COUNTER + 4 * index))
            assert value == counts[(port, index)], \
                f"port {port} {EVENTS[index]} counted {value}, want {counts[(port, index)]}"

    # A write clears, and an event in the clearing cycle counts after it
    await env.write(port_reg(0, P_COUNTER), 0)
    value, _ = await env.read(port_reg(0, P_COUNTER))
    assert value == 0, f"cleared counter reads {value}"
    env.events_manual = True
    await RisingEdge(dut.clk_i)
    dut.apb_paddr.value = port_reg(0, P_COUNTER + 4)
    dut.apb_pwrite.value = 1
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0xF
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    dut.events_i.value = 1 << (len(EVENTS) - 2)
    await RisingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.events_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    env.events_manual = False
    value, _ = await env.read(port_reg(0, P_COUNTER + 4))
    assert value == 1, f"counter cleared with a same-cycle event reads {value}, want 1"

    # Unmapped addresses
    bad = [0x0001, 0x0002, 0x001C, 0x0024, 0x00FC, 0x0100, 0x0800, 0x0FFC,
           port_reg(0, 0x3C), port_reg(0, 0x4C), port_reg(0, 0x7C),
           port_reg(0, P_COUNTER + 4 * len(EVENTS)), port_reg(0, 0xFC), port_reg(1, 0x21),
           0x1800, 0x2000, 0xFFFC, PORT_BASE + PORT_STRIDE * ports]
    for addr in bad:
        value, slverr = await env.read(addr)
        assert slverr == 1 and value == 0, f"read of {addr:#06x} gave {value:#x}/{slverr}"
        slverr = await env.write(addr, 0xFFFF_FFFF)
        assert slverr == 1, f"write to {addr:#06x} gave no PSLVERR"
    value, _ = await env.read(port_reg(0, P_TIMEOUT))
    assert value == shadow[0][P_TIMEOUT], "an unmapped write changed a register"

    # A read that starts in reset waits for PREADY and returns the right word
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.apb_paddr.value = REG_ID
    dut.apb_pwrite.value = 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(4):
        await ReadOnly()
        if int(dut.apb_pready.value):
            break
        await RisingEdge(dut.clk_i)
    else:
        raise AssertionError("APB access started in reset never completed")
    value, slverr = int(dut.apb_prdata.value), int(dut.apb_pslverr.value)
    assert (value, slverr) == (0x54435243, 0), f"ID read across reset gave {value:#x}/{slverr}"
    await RisingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    value, _ = await env.read(port_reg(0, P_TIMEOUT))
    assert value == 5000, f"TIMEOUT after reset reads {value}"
    env.finish()


def window_addresses(env):
    """Start addresses inside and just outside every enabled window."""
    addrs = []
    for port in range(env.build.ports):
        for base, limit, enable in env.decoder.win[port]:
            addrs += [base, base + 0x40, limit - 0xFFF, limit - 0x3F, base - 0x1000, limit + 1]
    return addrs


async def decode_errors(env):
    value, slverr = await env.read(REG_DECODE_ERRORS)
    assert slverr == 0
    return value


@cocotb.test()
async def test_write_decode(dut):
    """AW goes where the map says, ECAM shapes and strobes are checked, errors are counted."""
    env = await setup(dut, 11)
    env.b_ready_chance = 0.7
    for model in env.wports:
        model.req_ready_chance = 0.6
        model.data_ready_chance = 0.7
    await env.standard_map()
    await env.set_ctrl(1, 0x201)
    full_size = (env.build.data_bits // 8).bit_length() - 1
    strb_bits = env.build.strb_bits
    rng = random.Random(SEED * 13)
    awid = 0
    beat_bytes = env.build.data_bits // 8
    for addr in window_addresses(env):
        addr &= (1 << 64) - 1
        room = (0x1000 - addr % 0x1000) // beat_bytes
        env.send_write(Aw(awid % 16, addr, rng.randint(0, min(7, room - 1)), size=full_size))
        awid += 1
    ecam = env.decoder.ecam_base
    for bus in range(0, 12):
        for offset, size, strb in ((0x0, 2, 0xF), (0x4, 2, 0x3), (0x2, 1, 0xC), (0x3C, 0, 0x8),
                                   (0x10, 2, 0x0), (0x8, 2, 0xF0), (0x8, 2, 0x1F << 4),
                                   (0x0, 2, 1 << (strb_bits - 1))):
            addr = ecam_addr(ecam, bus, 2, 1, offset)
            lane = offset % strb_bits & ~3
            shifted = (strb << lane) & ((1 << strb_bits) - 1) if strb != 1 << (strb_bits - 1) \
                else strb
            env.send_write(Aw(awid % 16, addr, 0, size=size, strb=shifted))
            awid += 1
    env.send_write(Aw(1, ecam_addr(ecam, 1), 1, size=2))
    env.send_write(Aw(2, ecam_addr(ecam, 1), 0, size=3))
    for addr in (0, 0xDFFF_FFFF & ~0x3F, 0xF000_0000, 0xFFFF_FFFF_FFFF_F000):
        env.send_write(Aw(3, addr, 2, size=full_size))
    await env.drain()

    kinds = {aw.kind for model in env.wports for aw in model.taken}
    assert {REQ_MEM, REQ_CFG0, REQ_CFG1} <= kinds, f"kinds reaching ports: {kinds}"
    local = {aw.resp for aw in env.writes if aw.target == LOCAL}
    assert {DECERR, SLVERR} <= local, f"local write answers: {local}"
    refused = [aw for aw in env.writes if aw.target == LOCAL and aw.kind == REQ_LOCAL
               and aw.resp == SLVERR]
    assert refused, "no ECAM write was refused"
    assert await decode_errors(env) == env.counted_errors
    env.finish()


@cocotb.test()
async def test_write_routing(dut):
    """W beats reach the port of their burst in AW order under throttled ports and hosts."""
    env = await setup(dut, 12)
    await env.standard_map()
    rng = random.Random(SEED * 17)
    env.aw_valid_chance = 0.6
    env.w_valid_chance = 0.7
    env.b_ready_chance = 0.5
    for model in env.wports:
        model.req_ready_chance = rng.choice([0.2, 0.5, 1.0])
        model.data_ready_chance = rng.choice([0.3, 0.6, 1.0])
    full_size = (env.build.data_bits // 8).bit_length() - 1
    for index in range(240):
        port = rng.randrange(env.build.ports)
        base = env.decoder.win[port][0][0]
        length = rng.choice([0, 0, 1, 3, 7, 15, rng.randrange(64)])
        strb = rng.getrandbits(env.build.strb_bits) if rng.random() < 0.2 else None
        env.send_write(Aw(rng.randrange(8), base + rng.randrange(1 << 16) * 0x1000, length,
                          size=full_size, strb=strb))
        if index == 120:
            env.w_lead = False
    await env.drain(60000)
    for model in env.wports:
        assert model.taken, f"port {model.port} took no write"
    total = sum(aw.len + 1 for aw in env.writes)
    taken = sum(aw.w_taken for aw in env.writes)
    assert taken == total, f"ports took {taken} of {total} W beats"
    env.finish()


@cocotb.test()
async def test_write_b_order(dut):
    """B keeps per-ID order across ports, ECAM ranges and local answers."""
    env = await setup(dut, 13)
    await env.standard_map()
    rng = random.Random(SEED * 19)
    env.b_ready_chance = 0.6
    for model in env.wports:
        model.req_ready_chance = 0.7
        model.cfg_delay = (5, 40)
    ecam = env.decoder.ecam_base
    full_size = (env.build.data_bits // 8).bit_length() - 1
    claimed = [bus for port in range(env.build.ports)
               for bus in range(env.decoder.bus[port][0], env.decoder.bus[port][1] + 1)
               if env.decoder.bus[port][0]]
    for _ in range(200):
        choice = rng.random()
        awid = rng.randrange(4)
        if choice < 0.5:
            port = rng.randrange(env.build.ports)
            aw = Aw(awid, env.decoder.win[port][rng.randrange(2)][0] + 0x40 * rng.randrange(64),
                    rng.randrange(4), size=full_size)
        elif choice < 0.85:
            offset = 4 * rng.randrange(16)
            lane = offset % env.build.strb_bits
            aw = Aw(awid, ecam_addr(ecam, rng.choice(claimed), offset=offset), 0, size=2,
                    strb=0xF << lane)
        else:
            aw = Aw(awid, 0x40 * rng.randrange(1024), rng.randrange(3), size=full_size)
        env.send_write(aw, port_resp=rng.choice([OKAY, OKAY, SLVERR]))
    await env.drain(60000)
    env.finish()


@cocotb.test()
async def test_port_b_back_to_back(dut):
    """B of one port held up by the host then reaches it once a cycle, in port order."""
    env = await setup(dut, 32)
    await env.standard_map()
    env.b_ready_chance = 0.0
    full_size = (env.build.data_bits // 8).bit_length() - 1
    base = env.decoder.win[1][0][0]
    writes = [env.send_write(Aw(index % 4, base + 0x40 * index, 0, size=full_size))
              for index in range(24)]
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if all(aw.w_taken == 1 for aw in writes):
            break
    await ClockCycles(dut.clk_i, 20)
    assert not env.b_log, "B reached the host while BREADY was low"

    env.b_ready_chance = 1.0
    await env.drain(2000)
    cycles = [cycle for cycle, _ in env.b_log]
    assert [aw.serial for _, aw in env.b_log] == [aw.serial for aw in writes]
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    assert gaps == [1] * (len(writes) - 1), f"B cycles {cycles}"
    env.finish()


@cocotb.test()
async def test_write_cfg_then_mem(dut):
    """DR-3: a posted write after a configuration write of its ID waits for that B."""
    env = await setup(dut, 14)
    await env.standard_map()
    model = env.wports[0]
    model.cfg_delay = (80, 80)
    ecam = env.decoder.ecam_base
    secondary = env.decoder.bus[0][0]
    cfg = env.send_write(Aw(5, ecam_addr(ecam, secondary, offset=0x10), 0, size=2, strb=0xF << 16))
    mem = env.send_write(Aw(5, env.decoder.win[0][0][0], 1))
    other = env.send_write(Aw(6, env.decoder.win[0][0][0] + 0x1000, 0))
    await env.drain()
    cycles = {aw.serial: cycle for cycle, aw in env.b_log}
    take = {aw.serial: cycle for aw, cycle in zip(model.taken, model.take_cycles)}
    assert [aw.serial for aw in model.taken] == [cfg.serial, mem.serial, other.serial]
    assert take[mem.serial] > cycles[cfg.serial], "posted write handed on before the CfgWr's B"
    assert cycles[mem.serial] > cycles[cfg.serial], "posted B overtook the configuration B"
    env.finish()


@cocotb.test()
async def test_statistics(dut):
    """Egress weights and traffic counters: reset, masks, counting, clearing and PSLVERR."""
    env = await setup(dut, 31)
    ports = env.build.ports
    rng = random.Random(SEED * 31)
    mask32 = 0xFFFF_FFFF

    # The software header agrees with the map used here
    header = header_defines()
    for name, value in (("ORDER_WEIGHT", P_ORDER_WEIGHT), ("ORDER_WEIGHT_RESET", 0x0101),
                        ("ORDER_WEIGHT_HOST_MASK", 0x000F), ("ORDER_WEIGHT_PEER_MASK", 0x0F00),
                        ("ORDER_WEIGHT_HOST_SHIFT", 0), ("ORDER_WEIGHT_PEER_SHIFT", 8)):
        assert header.get(name) == value, f"header TCL_RC_{name} is {header.get(name)}, want {value:#x}"
    for index, name in enumerate(STATISTICS):
        key = "STAT_" + name.upper()
        assert header.get(key) == P_STATISTIC + 4 * index, f"header TCL_RC_{key}"

    def weights(port):
        value = int(dut.order_weight_o.value) >> (8 * port)
        return value & 0xF, (value >> 4) & 0xF

    # Reset values
    for port in range(ports):
        value, slverr = await env.read(port_reg(port, P_ORDER_WEIGHT))
        assert (value, slverr) == (0x0101, 0), f"ORDER_WEIGHT reset {value:#x}/{slverr}"
        assert weights(port) == (1, 1), f"port {port} weights at reset {weights(port)}"
        for index, name in enumerate(STATISTICS):
            value, slverr = await env.read(port_reg(port, P_STATISTIC + 4 * index))
            assert (value, slverr) == (0, 0), f"port {port} {name} reset {value:#x}/{slverr}"

    # Weight fields, strobes and the settings they drive
    shadow = [0x0101] * ports
    for _ in range(40):
        port = rng.randrange(ports)
        data = rng.getrandbits(32)
        strb = rng.choice([0xF, 0x1, 0x2, 0x4, 0x3, 0x0])
        assert await env.write(port_reg(port, P_ORDER_WEIGHT), data, strb) == 0
        mask = 0x0F0F
        for lane in range(4):
            if not (strb >> lane) & 1:
                mask &= ~(0xFF << (8 * lane))
        shadow[port] = (shadow[port] & ~mask) | (data & mask)
        value, slverr = await env.read(port_reg(port, P_ORDER_WEIGHT))
        assert (value, slverr) == (shadow[port], 0), \
            f"ORDER_WEIGHT wrote {data:#x}/{strb:#x} read {value:#x}, want {shadow[port]:#x}"
        assert weights(port) == (shadow[port] & 0xF, (shadow[port] >> 8) & 0xF), \
            f"port {port} weights {weights(port)} after {shadow[port]:#x}"

    # Counting: one TLP per direction and cycle, payload bytes, bursts and responses
    counts = [[0] * len(STATISTICS) for _ in range(ports)]
    for _ in range(300):
        for port in range(ports):
            tx = rx = None
            if rng.random() < 0.6:
                tx = (rng.randrange(3), rng.choice([0, 4, 64, 512, 4096, rng.randrange(1, 1025) * 4]))
                counts[port][tx[0]] += 1
                counts[port][6 + tx[0]] += tx[1]
            if rng.random() < 0.6:
                rx = (rng.randrange(3), rng.choice([0, 4, 128, 4096, rng.randrange(1, 1025) * 4]))
                counts[port][3 + rx[0]] += 1
                counts[port][9 + rx[0]] += rx[1]
            burst = int(rng.random() < 0.3)
            response = int(rng.random() < 0.3)
            counts[port][12] += burst
            counts[port][13] += response
            env.stats_pulses[port].append(stats_word(tx, rx, burst, response))
    await ClockCycles(dut.clk_i, 305)
    assert sum(counts[0][6:12]) > 0, "no bytes were counted"
    for port in range(ports):
        for index, name in enumerate(STATISTICS):
            value, _ = await env.read(port_reg(port, P_STATISTIC + 4 * index))
            want = min(counts[port][index], mask32)
            assert value == want, f"port {port} {name} counted {value}, want {want}"

    # Any write clears, whatever the data and strobes, and a pulse in the clearing cycle counts
    # after the clear
    for index in range(len(STATISTICS)):
        assert await env.write(port_reg(1 % ports, P_STATISTIC + 4 * index), 0x5A5A, 0x0) == 0
        value, _ = await env.read(port_reg(1 % ports, P_STATISTIC + 4 * index))
        assert value == 0, f"{STATISTICS[index]} reads {value} after a clear"
    await RisingEdge(dut.clk_i)
    dut.apb_paddr.value = port_reg(0, P_STATISTIC + 4 * 6)
    dut.apb_pwrite.value = 1
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0xF
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    env.stats_pulses[0].append(stats_word(tx=(0, 256)))
    await RisingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    await ClockCycles(dut.clk_i, 2)
    value, _ = await env.read(port_reg(0, P_STATISTIC + 4 * 6))
    assert value == 256, f"byte counter cleared with a same-cycle TLP reads {value}, want 256"
    value, _ = await env.read(port_reg(0, P_STATISTIC))
    assert value == counts[0][0] + 1, f"TX_POSTED_TLPS reads {value}, want {counts[0][0] + 1}"

    # Offsets around the new registers hold nothing
    for offset in (0x4C, 0x54, 0x5C, 0xB4, 0xBC, 0xF8, 0xFC, 0x51, 0xC2):
        value, slverr = await env.read(port_reg(0, offset))
        assert slverr == 1 and value == 0, f"read of {offset:#04x} gave {value:#x}/{slverr}"
        assert await env.write(port_reg(0, offset), 0xFFFF_FFFF) == 1, \
            f"write to {offset:#04x} gave no PSLVERR"
    value, _ = await env.read(port_reg(0, P_ORDER_WEIGHT))
    assert value == shadow[0], "an unmapped write changed ORDER_WEIGHT"
    if ports < 8:
        value, slverr = await env.read(port_reg(ports, P_ORDER_WEIGHT))
        assert (value, slverr) == (0, 1), "ORDER_WEIGHT of a port beyond the build answered"
    env.finish()


@cocotb.test()
async def test_error_counts(dut):
    """Local read and write answers in the same cycles are each counted once."""
    env = await setup(dut, 15)
    await env.set_ecam(0xE000_0000)
    for index in range(60):
        env.send(Ar(index % 8, 0x4000_0000 + index * 0x1000, 0))
        env.send_write(Aw(index % 8, 0x5000_0000 + index * 0x1000, 0))
    for index in range(10):
        env.send_write(Aw(9, ecam_addr(0xE000_0000, 3), index % 3, size=2 + index % 2))
    await env.drain()
    assert env.counted_errors == 130
    assert await decode_errors(env) == 130
    env.finish()


@cocotb.test()
async def test_read_side_buffer(dut):
    """DR-19: a port that takes no reads, and an ID held for another target, stall no one else."""
    env = await setup(dut, 16)
    await env.standard_map()
    ports = env.build.ports
    assert ports >= 3, "the case needs three ports"
    blocked = env.ports[0]
    blocked.ready_chance = 0.0
    stuck = [env.send(Ar(1, env.decoder.win[0][0][0] + 0x1000 * index, 3)) for index in range(6)]

    # ID 2 has a read at port 1 whose tags wait, so its read to port 2 is held
    env.ports[1].hold = True
    first = env.send(Ar(2, env.decoder.win[1][0][0], 1))
    held = env.send(Ar(2, env.decoder.win[2][1][0], 0))

    rng = random.Random(SEED * 23)
    free = []
    for index in range(40):
        port = rng.randrange(2, ports + 1)
        addr = env.decoder.win[port][0][0] + 0x40 * index if port < ports else 0x40 * index
        free.append(env.send(Ar(3 + index % 5, addr, rng.randrange(4))))
    for _ in range(3000):
        await RisingEdge(dut.clk_i)
        if all(ar not in env.expected[ar.id] for ar in free):
            break
    open_reads = [hex(ar.addr) for ar in free if ar in env.expected[ar.id]]
    assert not open_reads, f"reads of other IDs still open: {open_reads}"
    assert not blocked.taken, "port 0 took a read while not ready"
    assert [r["addr"] for r in env.ports[1].taken] == [first.addr]
    assert held.addr not in [r["addr"] for r in env.ports[2].taken], "held read passed"

    env.ports[1].hold = False
    blocked.ready_chance = 1.0
    await env.drain()
    assert [r["addr"] for r in blocked.taken] == [ar.addr for ar in stuck]
    assert env.ports[2].accept_cycles[-1] > env.rlast_cycles[2][0], "held read left early"
    env.finish()


@cocotb.test()
async def test_read_queue_full(dut):
    """Reads past the queue's capacity for a blocked port stall AR, and nothing is lost."""
    env = await setup(dut, 17)
    await env.standard_map()
    blocked = env.ports[0]
    blocked.ready_chance = 0.0
    for index in range(48):
        env.send(Ar(index % 3, env.decoder.win[0][0][0] + 0x1000 * index, 1))
    await ClockCycles(dut.clk_i, 200)
    accepted = len(env.ar_accept)
    assert 32 <= accepted < 48, f"{accepted} reads accepted for a port that takes none"
    blocked.ready_chance = 0.5
    await env.drain()
    env.finish()


@cocotb.test()
async def test_contained(dut):
    """A contained port's new requests are answered here, and other ports keep going."""
    env = await setup(dut, 18)
    await env.standard_map()
    ports = env.build.ports
    victim = env.ports[0]
    victim.ready_chance = 0.0
    env.wports[0].req_ready_chance = 0.0
    base = env.decoder.win[0][0][0]
    queued = [env.send(Ar(1, base + 0x1000 * index, 1)) for index in range(3)]
    await ClockCycles(dut.clk_i, 20)
    env.decoder.contained[0] = 1
    await ClockCycles(dut.clk_i, 2)

    before = await decode_errors(env)
    rng = random.Random(SEED * 29)
    answered = []
    for index in range(20):
        answered.append(env.send(Ar(2 + index % 3, base + 0x40 * index, rng.randrange(4))))
        env.send_write(Aw(2 + index % 3, base + 0x40 * index, rng.randrange(4)))
        if ports > 1:
            port = 1 + index % (ports - 1)
            env.send(Ar(6, env.decoder.win[port][0][0] + 0x40 * index, 1))
            env.send_write(Aw(7, env.decoder.win[port][0][0] + 0x40 * index, 1))
    secondary = env.decoder.bus[0][0]
    env.send(Ar(8, ecam_addr(env.decoder.ecam_base, secondary), 0, size=2))
    env.send_write(Aw(8, ecam_addr(env.decoder.ecam_base, secondary), 0, size=2, strb=0xF))
    for _ in range(3000):
        await RisingEdge(dut.clk_i)
        if all(ar not in env.expected[ar.id] for ar in answered) and not any(
                env.wexpected[i] for i in env.wexpected):
            break
    assert all(ar.ones for ar in answered)
    assert all(ar not in env.expected[ar.id] for ar in answered), \
        "reads to the contained port were not answered while it took nothing"
    assert not env.wports[0].taken, "a write reached the contained port"
    assert await decode_errors(env) == before, "contained answers counted as decode errors"

    # All-ones with OKAY once ERROR_ALL_ONES is set
    await env.set_ctrl(0, 0x213)
    okay = [env.send(Ar(4, base + 0x2000, 2)) for _ in range(2)]
    await ClockCycles(dut.clk_i, 200)
    assert all(ar.resp == OKAY and ar not in env.expected[ar.id] for ar in okay)

    # Reads queued before containment still go to the port
    victim.ready_chance = 1.0
    await env.drain()
    assert [r["addr"] for r in victim.taken] == [ar.addr for ar in queued]
    env.decoder.contained[0] = 0
    await ClockCycles(dut.clk_i, 2)
    env.send(Ar(1, base, 0))
    env.send_write(Aw(1, base, 0))
    env.wports[0].req_ready_chance = 1.0
    await env.drain()
    assert len(victim.taken) == len(queued) + 1 and len(env.wports[0].taken) == 1
    env.finish()


@cocotb.test()
async def test_reset_mixed(dut):
    """Reset under reads and writes, then a read and a write in the first cycle after it."""
    env = await setup(dut, 19)
    await env.standard_map()
    rng = random.Random(SEED * 31)
    env.w_valid_chance = 0.6
    for model in env.wports:
        model.req_ready_chance = 0.5
    for index in range(60):
        port = rng.randrange(env.build.ports)
        env.send(Ar(index % 4, env.decoder.win[port][0][0] + index * 0x1000, 7))
        env.send_write(Aw(index % 4, env.decoder.win[port][0][0] + index * 0x1000, 7))
    await ClockCycles(dut.clk_i, 40)
    assert env.b_log and env.r_beats, "no traffic before the reset"
    await env.reset()
    env.counted_errors = 0
    env.send(Ar(3, 0x40, 0))
    env.send_write(Aw(3, 0x80, 1))
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.s_axi_arvalid.value) and int(dut.s_axi_awvalid.value), "no access offered"
    await env.drain()
    assert [aw.resp for aw in env.writes] == [DECERR]
    assert await decode_errors(env) == 2
    await env.standard_map()
    port = env.build.ports - 1
    env.send(Ar(4, env.decoder.win[port][0][0], 3))
    env.send_write(Aw(4, env.decoder.win[port][0][0], 3))
    await env.drain()
    env.finish()


@cocotb.test()
async def test_random_mixed(dut):
    """Random reads and writes to every target, with a port contained for a while."""
    env = await setup(dut, 20)
    await env.standard_map()
    rng = random.Random(SEED * 37)
    env.ar_valid_chance = 0.7
    env.aw_valid_chance = 0.7
    env.w_valid_chance = 0.8
    env.r_ready_chance = 0.6
    env.b_ready_chance = 0.6
    for model in env.ports:
        model.ready_chance = 0.5
        model.valid_chance = 0.8
    for model in env.wports:
        model.req_ready_chance = 0.5
        model.data_ready_chance = 0.7
        model.cfg_delay = (5, 30)
    ecam = env.decoder.ecam_base
    full_size = (env.build.data_bits // 8).bit_length() - 1
    claimed = [bus for port in range(env.build.ports)
               for bus in range(env.decoder.bus[port][0], env.decoder.bus[port][1] + 1)
               if env.decoder.bus[port][0]]
    for phase in range(3):
        if phase == 1:
            env.decoder.contained[env.build.ports - 1] = 1
        if phase == 2:
            env.decoder.contained[env.build.ports - 1] = 0
        await ClockCycles(dut.clk_i, 2)
        for _ in range(120):
            choice = rng.random()
            port = rng.randrange(env.build.ports)
            addr = env.decoder.win[port][rng.randrange(2)][0] + 0x40 * rng.randrange(64)
            if choice < 0.4:
                env.send(Ar(rng.randrange(6), addr, rng.randrange(8), size=full_size))
            elif choice < 0.75:
                env.send_write(Aw(rng.randrange(6), addr, rng.randrange(8), size=full_size))
            elif choice < 0.85:
                offset = 4 * rng.randrange(16)
                env.send_write(Aw(rng.randrange(6), ecam_addr(ecam, rng.choice(claimed), offset=offset),
                                  0, size=2, strb=(0xF << (offset % env.build.strb_bits))),
                               port_resp=rng.choice([OKAY, SLVERR]))
            elif choice < 0.93:
                env.send(Ar(rng.randrange(6), ecam_addr(ecam, rng.randrange(12)), 0, size=2))
            else:
                env.send_write(Aw(rng.randrange(6), 0x40 * rng.randrange(4096), rng.randrange(4)))
        await env.drain(60000)
    assert await decode_errors(env) == env.counted_errors
    env.finish()


@cocotb.test()
async def test_held_ids(dut):
    """Held reads of many IDs leave as their own IDs drain, not in the order they were held."""
    env = await setup(dut, 21)
    await env.standard_map()
    first, second = env.ports[0], env.ports[1]
    first.hold = True
    ids = list(range(12))
    for arid in ids:
        env.send(Ar(arid, env.decoder.win[0][0][0] + 0x1000 * arid, 1))
    held = {}
    for arid in reversed(ids):
        held[arid] = env.send(Ar(arid, env.decoder.win[1][0][0] + 0x1000 * arid, 0))
    await ClockCycles(dut.clk_i, 60)
    assert not second.taken, "a held read left before its ID drained"
    first.hold = False
    await env.drain()
    taken = {req["id"]: cycle for req, cycle in zip(second.taken, second.accept_cycles)}
    for arid in ids:
        wait = taken[arid] - env.rlast_cycles[arid][0]
        assert 0 < wait <= len(ids) + 6, f"ID {arid} held read left {wait} cycles after its RLAST"
    env.finish()


@cocotb.test()
async def test_read_queue_stress(dut):
    """Few IDs over every target while ports stop taking reads for long spells."""
    env = await setup(dut, 22)
    await env.standard_map()
    rng = random.Random(SEED * 41)
    env.r_ready_chance = 0.7
    for model in env.ports:
        model.max_tag_beats = 3
    targets = [(port, env.decoder.win[port][0][0]) for port in range(env.build.ports)]
    for index in range(250):
        port, base = rng.choice(targets + [(None, 0)])
        env.send(Ar(rng.randrange(4), base + 0x40 * rng.randrange(1 << 12), rng.randrange(4)))
    peak = 0
    for _ in range(40000):
        await RisingEdge(dut.clk_i)
        if env.cycle % 100 == 0:
            for model in env.ports:
                model.ready_chance = rng.choice([0.0, 0.0, 0.3, 1.0])
                model.hold = rng.random() < 0.3
        if env.cycle % 8 == 0:
            peak = max(peak, sum(len(q) for q in env.expected.values()))
            if env.idle():
                break
    for model in env.ports:
        model.ready_chance = 1.0
        model.hold = False
    await env.drain()
    assert peak >= 32, f"at most {peak} reads were open at once"
    env.finish()


@cocotb.test()
async def test_contained_while_offered(dut):
    """A read offered while the read queue is full waits on AR. Its port is contained before the
    read is accepted, so it is answered locally with the response the port's CTRL then gives."""
    env = await setup(dut, 23)
    await env.standard_map()
    env.ports[0].ready_chance = 0.0
    for index in range(33):
        env.send(Ar(0, env.decoder.win[0][0][0] + 0x1000 * index, 0))
    waiting = env.send(Ar(1, env.decoder.win[1][0][0], 1))
    await ClockCycles(dut.clk_i, 60)

    # 32 entries and port 0's request register
    assert len(env.ar_accept) == 33, f"{len(env.ar_accept)} reads accepted, 33 fit"
    assert not env.ports[1].taken, "the read passed a full queue"
    env.decoder.contained[1] = 1
    await env.set_ctrl(1, 0x213)
    await ClockCycles(dut.clk_i, 10)
    assert len(env.ar_accept) == 33, "AR accepted a read while 32 waited"
    waiting.target, waiting.kind, waiting.resp = env.decoder.decode_read(waiting)
    env.ports[0].ready_chance = 1.0
    await ClockCycles(dut.clk_i, 60)
    answered = env.send(Ar(2, env.decoder.win[1][0][0] + 0x40, 0))
    await env.drain()
    assert not env.ports[1].taken, "a read accepted while its port was contained reached it"
    assert waiting.ones and waiting.resp == OKAY
    assert answered.ones and answered.resp == OKAY
    env.finish()


@cocotb.test()
async def test_contained_read_waits_past_release(dut):
    """A read accepted while its port is contained, and still in the decode stages when the
    port is released, is answered locally. The read queue is one entry short of full, so the
    read takes its last entry."""
    env = await setup(dut, 24)
    await env.standard_map()
    blocked = env.ports[0]
    base = env.decoder.win[0][0][0]

    # 32 entries and port 0's request register, less one
    blocked.ready_chance = 0.0
    for index in range(32):
        env.send(Ar(0, base + 0x1000 * index, 0))
    await ClockCycles(dut.clk_i, 200)
    accepted = len(env.ar_accept)
    assert accepted == 32, f"{accepted} of 32 reads accepted"
    env.decoder.contained[1] = 1
    await ClockCycles(dut.clk_i, 2)
    waiting = env.send(Ar(1, env.decoder.win[1][0][0], 1))

    # Release in the cycle the AR's acceptance is seen, one or two cycles after the handshake
    for _ in range(50):
        await RisingEdge(dut.clk_i)
        if len(env.ar_accept) > accepted:
            break
    assert len(env.ar_accept) == accepted + 1, "the read was not accepted on AR"
    env.decoder.contained[1] = 0
    await ClockCycles(dut.clk_i, 10)
    blocked.ready_chance = 1.0
    await env.drain()
    assert waiting.ones and not env.ports[1].taken, "the read reached its port after the release"
    env.finish()


@cocotb.test()
async def test_held_release_meets_read(dut):
    """ID 9 is held for port 1 behind its read at port 0 while reads of other IDs go to port 1,
    one a cycle, and port 1 takes none. The port 0 read returns RLAST in the middle of the
    stream. Every read accepted on AR two or more cycles before that RLAST reaches port 1 ahead
    of the released read, and reads that were never held reach it in AR order."""
    env = await setup(dut, 25)
    await env.standard_map()
    first, second = env.ports[0], env.ports[1]
    first.hold = True
    second.ready_chance = 0.0
    env.send(Ar(9, env.decoder.win[0][0][0], 0))
    await ClockCycles(dut.clk_i, 20)
    held = env.send(Ar(9, env.decoder.win[1][0][0], 0))
    await ClockCycles(dut.clk_i, 20)
    accepted = len(env.ar_accept)
    stream = [env.send(Ar(10 + index, env.decoder.win[1][0][0] + 0x1000 * (index + 1), 0))
              for index in range(28)]
    while len(env.ar_accept) < accepted + 10:
        await RisingEdge(dut.clk_i)
    first.hold = False
    while len(env.ar_accept) < accepted + len(stream):
        await RisingEdge(dut.clk_i)
    await ClockCycles(dut.clk_i, 20)
    second.ready_chance = 1.0
    await env.drain()

    # ar_accept logs the cycle after the handshake, rlast_cycles the cycle of the handshake
    rlast = env.rlast_cycles[9][0]
    handshake = {id(ar): cycle - 1 for cycle, ar in env.ar_accept}
    order = [(req["id"], req["addr"]) for req in second.taken]
    position = {key: index for index, key in enumerate(order)}
    released = position[(held.id, held.addr)]
    early = [ar for ar in stream if handshake[id(ar)] <= rlast - 2]
    assert early and len(early) < len(stream), "the RLAST did not fall inside the stream"
    for ar in early:
        assert position[(ar.id, ar.addr)] < released, (
            f"ID {ar.id:#x} accepted in cycle {handshake[id(ar)]} reached port 1 after the read "
            f"released by the RLAST in cycle {rlast}")
    stream_order = [position[(ar.id, ar.addr)] for ar in stream]
    assert stream_order == sorted(stream_order), "reads of other IDs left AR order"
    assert second.accept_cycles[released] > rlast, "the held read left before its RLAST"
    env.finish()


async def count_queue_events(dut, counts):
    """Count the read queue's same-cycle cases: a held read and the incoming read joining one
    list, and the incoming read joining its ID's held reads while the first of them moves out,
    as the only one or with others behind it."""
    queue = dut.u_host_frontend.u_ar_queue
    look_bits = len(queue.held_in_look)
    count_bits = len(queue.held_count_q) >> look_bits
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if not int(dut.rst_ni.value):
            continue
        counts["both_push"] += int(queue.both_push.value)
        if int(queue.held_same_look.value):
            look = int(queue.held_in_look.value)
            held = (queue.held_count_q.value.to_unsigned() >> (look * count_bits)) & (
                (1 << count_bits) - 1)
            counts["same_id_only" if held == 1 else "same_id_more"] += 1


@cocotb.test()
async def test_release_meets_reads_random(dut):
    """Reads of a few IDs hop between the ports and the local responder while the ports stall
    and hold their answers at random, so held reads are released while other reads reach the
    queue, often in one cycle and for one list. Reads that were never held reach each port in
    AR order. A held read reaches its port only after the RLAST that releases it, and behind
    every read of another ID that was never held and was accepted two or more cycles before
    that RLAST."""
    env = await setup(dut, 26)
    await env.standard_map()
    rng = random.Random(SEED * 43)
    env.ar_valid_chance = 0.9
    env.r_ready_chance = 0.8
    ports = env.build.ports
    counts = collections.Counter()
    cocotb.start_soon(count_queue_events(dut, counts))
    reads = []

    # Many held reads of few IDs, then few of many IDs, which leaves AR room around releases
    for ids, switch, hold, count in ((6, 0.15, 0.3, 1200), (16, 0.03, 0.1, 3000)):
        home = [rng.randrange(ports + 1) for _ in range(ids)]
        for index in range(len(reads), len(reads) + count):
            arid = rng.randrange(ids)
            if rng.random() < switch:
                home[arid] = rng.randrange(ports + 1)
            target = home[arid]
            if target == ports:
                addr = 0x1000_0000 + 0x40 * index
            else:
                addr = env.decoder.win[target][0][0] + 0x40 * index
            reads.append(env.send(Ar(arid, addr, rng.randrange(3))))
        for _ in range(60000):
            await RisingEdge(dut.clk_i)
            if env.cycle % 40 == 0:
                for model in env.ports:
                    model.ready_chance = rng.choice([0.0, 0.3, 1.0, 1.0])
                    model.hold = rng.random() < hold
            if env.idle():
                break
        for model in env.ports:
            model.ready_chance = 1.0
            model.hold = False
        await env.drain()
    env.finish()

    # AR handshake and RLAST of every read, R being in AR order per ID
    handshake = {id(ar): cycle - 1 for cycle, ar in env.ar_accept}
    rlast = {}
    earlier = collections.defaultdict(list)
    for ar in reads:
        rlast[id(ar)] = env.rlast_cycles[ar.id][len(earlier[ar.id])]
        earlier[ar.id].append(ar)

    # A read reaches the queue 3 cycles after its AR and sees RLASTs up to the cycle before.
    # It is certainly not held when every earlier read of its ID still open then went to its
    # target and was not held either.
    free = {}
    release = {}
    for ar in reads:
        before = earlier[ar.id][:earlier[ar.id].index(ar)]
        arrival = handshake[id(ar)] + 3
        free[id(ar)] = all(rlast[id(e)] < arrival or (e.target == ar.target and free[id(e)])
                           for e in before)
        others = [rlast[id(e)] for e in before if e.target != ar.target]
        release[id(ar)] = max(others) if others else None

    held_reads = 0
    pairs = 0
    tight = 0
    for port, model in enumerate(env.ports):
        position = {(req["id"], req["addr"]): index for index, req in enumerate(model.taken)}
        accepted = dict(zip(position, model.accept_cycles))
        at_port = [ar for ar in reads if ar.target == port]
        unheld = [ar for ar in at_port if free[id(ar)]]
        order = [position[(ar.id, ar.addr)] for ar in unheld]
        assert order == sorted(order), f"reads never held reached port {port} out of AR order"
        for held in at_port:
            end = release[id(held)]
            if end is None or end < handshake[id(held)] + 3:
                continue
            key = (held.id, held.addr)
            held_reads += 1
            assert accepted[key] > end, (
                f"ID {held.id} read {held.addr:#x} reached port {port} in cycle {accepted[key]}, "
                f"before the RLAST in cycle {end} that releases it")
            for ar in unheld:
                if ar.id == held.id or handshake[id(ar)] > end - 2:
                    continue
                tight += handshake[id(ar)] == end - 2
                pairs += 1
                assert position[(ar.id, ar.addr)] < position[key], (
                    f"ID {ar.id} read {ar.addr:#x} accepted in cycle {handshake[id(ar)]} reached "
                    f"port {port} after ID {held.id} read {held.addr:#x}, released by the RLAST "
                    f"in cycle {end}")
    dut._log.info(f"{held_reads} held reads checked against {pairs} reads, {tight} of them "
                  f"accepted two cycles before the release, queue events {dict(counts)}")
    assert held_reads and pairs, "no held read was released with a read of another ID behind it"
    for case in ("both_push", "same_id_only", "same_id_more"):
        assert counts[case], f"the read queue never met case {case}"


@cocotb.test()
async def test_read_queue_room_after_offer(dut):
    """With 32 reads waiting for port 0 and a further read offered on AR, port 0 takes one read.
    The read behind it is offered in the next cycle and stops counting as waiting one cycle
    later, so AR takes the offered read exactly two cycles after port 0's handshake."""
    env = await setup(dut, 27)
    await env.standard_map()
    blocked = env.ports[0]
    blocked.ready_chance = 0.0
    base = env.decoder.win[0][0][0]
    for index in range(34):
        env.send(Ar(0, base + 0x1000 * index, 0))
    await ClockCycles(dut.clk_i, 80)
    assert len(env.ar_accept) == 33, f"{len(env.ar_accept)} reads accepted, 33 fit"

    # One request handshake, in the cycle after the ready set here
    blocked.ready_chance = 1.0
    await RisingEdge(dut.clk_i)
    blocked.ready_chance = 0.0
    for _ in range(20):
        await RisingEdge(dut.clk_i)
        if len(env.ar_accept) == 34:
            break
    assert len(blocked.taken) == 1, f"port 0 took {len(blocked.taken)} reads"
    handshake = env.ar_accept[-1][0] - 1
    assert handshake == blocked.accept_cycles[0] + 2, (
        f"AR took the read in cycle {handshake}, port 0 took one in cycle "
        f"{blocked.accept_cycles[0]}")
    blocked.ready_chance = 1.0
    await env.drain()
    env.finish()
