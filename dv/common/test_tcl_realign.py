"""tcl_realign: random packets, lane offsets and backpressure against a DW model."""

import random

import cocotb
import pytest
from cocotb.triggers import RisingEdge

from common_tb import chance, run_bench, settle, start

DW_BITS = 32
DW_MASK = (1 << DW_BITS) - 1


def make_packet(rng, lanes, max_dws, first=None, target=None):
    length = rng.randint(1, max_dws)
    if first is None:
        first = rng.randrange(lanes)
    if target is None:
        target = rng.randrange(lanes)
    dws = [rng.getrandbits(DW_BITS) for _ in range(length)]
    return dict(dws=dws, first=first, target=target, side=rng.getrandbits(8))


def input_beats(rng, packet, lanes):
    """Beats as (data, sop, eop, last lane), with garbage outside the packet."""
    beats = []
    position = packet["first"]
    remaining = list(packet["dws"])
    while remaining:
        data = [rng.getrandbits(DW_BITS) for _ in range(lanes)]
        lane = position
        while remaining and lane < lanes:
            data[lane] = remaining.pop(0)
            lane += 1
        value = 0
        for index, dw in enumerate(data):
            value |= dw << (index * DW_BITS)
        beats.append([value, not beats, not remaining, lane - 1])
        position = 0
    return beats


def expected_beats(packet, lanes):
    """Output beats as {lane: dw} maps, with sop, eop and last lane."""
    target = packet["target"]
    count = len(packet["dws"])
    beat_count = (target + count + lanes - 1) // lanes
    beats = [dict() for _ in range(beat_count)]
    for index, dw in enumerate(packet["dws"]):
        place = target + index
        beats[place // lanes][place % lanes] = dw
    last_lane = (target + count - 1) % lanes
    return [
        (lane_map, index == 0, index == beat_count - 1, last_lane)
        for index, lane_map in enumerate(beats)
    ]


async def run_packets(dut, packets, in_percent, out_percent, seed):
    lanes = int(dut.DataBits.value) // DW_BITS
    rng = random.Random(seed)
    stream = []
    for packet in packets:
        for beat in input_beats(rng, packet, lanes):
            stream.append((packet, beat))
    expected = []
    for packet in packets:
        for lane_map, sop, eop, last in expected_beats(packet, lanes):
            expected.append((lane_map, sop, eop, last, packet["side"]))

    await start(dut)
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    received = 0
    cycles = 0
    position = 0
    valid = False
    while received < len(expected):
        cycles += 1
        assert cycles < 20 * len(expected) + 100, "stream stopped"
        if not valid and position < len(stream) and chance(rng, in_percent):
            valid = True
        if valid:
            packet, (data, sop, eop, last) = stream[position]
            dut.in_data_i.value = data
            dut.in_sop_i.value = int(sop)
            dut.in_eop_i.value = int(eop)
            dut.in_first_lane_i.value = packet["first"] if sop else rng.randrange(lanes)
            dut.target_lane_i.value = packet["target"] if sop else rng.randrange(lanes)
            dut.in_last_lane_i.value = last if eop else rng.randrange(lanes)
            dut.in_side_i.value = packet["side"] if sop else rng.getrandbits(8)
        dut.in_valid_i.value = int(valid)
        out_ready = chance(rng, out_percent)
        dut.out_ready_i.value = int(out_ready)

        await settle()
        accepted = valid and int(dut.in_ready_o.value)
        if int(dut.out_valid_o.value) and out_ready:
            lane_map, sop, eop, last, side = expected[received]
            data = int(dut.out_data_o.value)
            for lane, dw in lane_map.items():
                got = (data >> (lane * DW_BITS)) & DW_MASK
                assert got == dw, f"beat {received} lane {lane}: {got:#x} != {dw:#x}"
            assert int(dut.out_sop_o.value) == sop, f"beat {received} sop"
            assert int(dut.out_eop_o.value) == eop, f"beat {received} eop"
            assert int(dut.out_side_o.value) == side, f"beat {received} side"
            if eop:
                assert int(dut.out_last_lane_o.value) == last, f"beat {received} last lane"
            received += 1
        await RisingEdge(dut.clk_i)
        if accepted:
            valid = False
            position += 1
    assert position == len(stream), "input beats left over"
    return cycles


@cocotb.test()
async def realign_random(dut):
    lanes = int(dut.DataBits.value) // DW_BITS
    rng = random.Random(41)
    packets = [make_packet(rng, lanes, 5 * lanes) for _ in range(300)]
    await run_packets(dut, packets, 75, 70, 42)


@cocotb.test()
async def realign_short_packets(dut):
    """One- and two-beat packets with every first and target lane pair."""
    lanes = int(dut.DataBits.value) // DW_BITS
    rng = random.Random(43)
    packets = [
        make_packet(rng, lanes, lanes + 2, first, target)
        for first in range(lanes)
        for target in range(lanes)
    ]
    rng.shuffle(packets)
    await run_packets(dut, packets, 90, 80, 44)


@cocotb.test()
async def realign_full_rate(dut):
    """Packets that gain no beat pass at one beat per cycle without stalls."""
    lanes = int(dut.DataBits.value) // DW_BITS
    rng = random.Random(45)
    packets = []
    for _ in range(40):
        target = rng.randrange(lanes)
        length = rng.randint(1, 4) * lanes - target
        packet = make_packet(rng, lanes, 1, 0, target)
        packet["dws"] = [rng.getrandbits(DW_BITS) for _ in range(length)]
        packets.append(packet)
    beats = sum((len(packet["dws"]) + lanes - 1) // lanes for packet in packets)
    cycles = await run_packets(dut, packets, 100, 100, 46)
    assert cycles <= beats + 2, f"{beats} beats took {cycles} cycles"


@pytest.mark.parametrize("data_bits", [512, 256])
def test_tcl_realign(data_bits):
    run_bench(__file__, "tcl_realign", f"realign_{data_bits}", dict(DataBits=data_bits))
