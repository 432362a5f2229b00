"""tcl_rr_arb and tcl_wrr_arb against a cycle model written from their description."""

import random

import cocotb
import pytest
from cocotb.triggers import RisingEdge

from common_tb import chance, run_bench, settle, start


class ArbiterModel:
    """Round-robin with lock, and optional per-requester credits."""

    def __init__(self, requesters, weighted):
        self.requesters = requesters
        self.weighted = weighted
        self.last = None
        self.locked = False
        self.locked_index = 0
        self.credit = [0] * requesters

    def _round_robin(self, requests):
        after = [index for index in requests if self.last is not None and index > self.last]
        pool = after if after else requests
        return min(pool) if pool else None

    def grant(self, requests):
        if self.locked:
            return self.locked_index if self.locked_index in requests else None
        if self.weighted:
            funded = [index for index in requests if self.credit[index] > 0]
            if funded:
                return self._round_robin(funded)
        return self._round_robin(requests)

    def accept(self, index, lock, weights):
        if self.weighted and not lock:
            if self.credit[index] == 0:
                self.credit = [max(weight, 1) for weight in weights]
            self.credit[index] -= 1
        self.last = index
        self.locked = lock
        self.locked_index = index


async def run_random(
    dut, cycles, seed, weights=None, ready_percent=70, packet_max=4, reweight_percent=0
):
    requesters = int(dut.Requesters.value)
    weighted = int(dut.Weighted.value) != 0
    weight_bits = int(dut.WeightBits.value)
    rng = random.Random(seed)
    model = ArbiterModel(requesters, weighted)
    if weights is None:
        weights = [rng.randrange(1 << weight_bits) for _ in range(requesters)]
    packed = 0
    for index, weight in enumerate(weights):
        packed |= weight << (index * weight_bits)

    await start(dut)
    dut.weight_i.value = packed
    dut.lock_i.value = 0
    dut.ready_i.value = 0
    dut.req_i.value = 0

    # Each requester holds a packet of some beats until its last beat is taken
    beats_left = [0] * requesters
    grants = [0] * requesters
    order = []
    for _ in range(cycles):
        if chance(rng, reweight_percent):
            weights = [rng.randrange(1 << weight_bits) for _ in range(requesters)]
            packed = 0
            for index, weight in enumerate(weights):
                packed |= weight << (index * weight_bits)
            dut.weight_i.value = packed
        for index in range(requesters):
            if beats_left[index] == 0 and chance(rng, 30):
                beats_left[index] = rng.randint(1, packet_max)
            elif beats_left[index] and not (model.locked and model.locked_index == index):
                if chance(rng, 3):
                    beats_left[index] = 0
        requests = [index for index in range(requesters) if beats_left[index]]
        expected = model.grant(requests)
        lock = expected is not None and beats_left[expected] > 1
        ready = chance(rng, ready_percent)
        dut.req_i.value = sum(1 << index for index in requests)
        dut.lock_i.value = int(lock)
        dut.ready_i.value = int(ready)

        await settle()
        valid = int(dut.valid_o.value)
        assert valid == (expected is not None), f"valid {valid}, model {expected}"
        if expected is not None:
            assert int(dut.index_o.value) == expected, "index"
            assert int(dut.grant_o.value) == 1 << expected, "grant"
        else:
            assert int(dut.grant_o.value) == 0, "grant without request"
        await RisingEdge(dut.clk_i)
        if expected is not None and ready:
            model.accept(expected, lock, weights)
            beats_left[expected] -= 1
            if not lock:
                grants[expected] += 1
                order.append(expected)
    return grants, order


@cocotb.test()
async def arb_random(dut):
    grants, _ = await run_random(dut, 4000, 51)
    assert sum(grants) > 300


@cocotb.test()
async def arb_random_weights_change(dut):
    """Weights change under traffic and count from the next reload."""
    grants, _ = await run_random(dut, 3000, 61, ready_percent=50, reweight_percent=2)
    assert sum(grants) > 200


@cocotb.test()
async def arb_share(dut):
    """With every requester busy and one-beat packets, grants follow the weights."""
    requesters = int(dut.Requesters.value)
    weighted = int(dut.Weighted.value) != 0
    weights = [index % 4 + (index // 4) for index in range(requesters)]
    await start(dut)
    packed = 0
    for index, weight in enumerate(weights):
        packed |= weight << (index * int(dut.WeightBits.value))
    dut.weight_i.value = packed
    dut.req_i.value = (1 << requesters) - 1
    dut.lock_i.value = 0
    dut.ready_i.value = 1
    shares = [max(weight, 1) if weighted else 1 for weight in weights]
    rounds = 20
    counts = [0] * requesters
    order = []
    for _ in range(rounds * sum(shares)):
        await settle()
        assert int(dut.valid_o.value) == 1
        index = int(dut.index_o.value)
        counts[index] += 1
        order.append(index)
        await RisingEdge(dut.clk_i)
    # One round may be split across the window ends
    for index in range(requesters):
        assert abs(counts[index] - rounds * shares[index]) <= shares[index], (
            f"requester {index}: {counts[index]} grants for share {shares[index]}"
        )
    if not weighted:
        assert order[:requesters] == list(range(requesters)), f"rotation {order[:requesters]}"


CONFIGS = {
    "rr_5": dict(Requesters=5, Weighted=0),
    "rr_1": dict(Requesters=1, Weighted=0),
    "wrr_5": dict(Requesters=5, Weighted=1),
    "wrr_8": dict(Requesters=8, Weighted=1, WeightBits=3),
}


@pytest.mark.parametrize("config", list(CONFIGS))
def test_tcl_arb(config):
    run_bench(__file__, "tcl_arb", f"arb_{config}", CONFIGS[config])
