"""cocotb tests of the reassembly engine unit."""

import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import reasm_model as m
from reasm_env import Env

SEED = int(os.environ.get("REASM_SEED", "1"))


def random_pieces(env, count, ids, cfg_share=0.05, flush_share=0.03, max_bytes=4096):
    for _ in range(count):
        ident = env.rng.choice(ids) % (1 << env.id_bits)
        roll = env.rng.random()
        if roll < cfg_share:
            piece = m.make_cfg_piece(env.rng, ident)
        elif roll < cfg_share + flush_share:
            piece = m.make_flush_piece(env.rng, ident)
        else:
            piece = m.make_mem_piece(env.rng, ident, env.data_bytes, max_bytes=max_bytes)
        piece.last = env.rng.random() < 0.7
        env.add_piece(piece)


@cocotb.test()
async def random_many_ids(dut):
    """Random reads of 64 to 4096 bytes, RCB 64, random tag order, many IDs, R backpressure."""
    env = Env(dut, SEED, rcb=64, ready_prob=0.8)
    await env.start()
    count = 200 if env.data_bytes == 64 else 120
    random_pieces(env, count, list(range(40)))
    await env.drain()
    assert len(env.answered) == count


@cocotb.test()
async def random_one_id(dut):
    """Random reads on one AXI ID with completions split at RCB 128."""
    env = Env(dut, SEED + 1, rcb=128, ready_prob=0.7, valid_prob=0.9)
    await env.start()
    random_pieces(env, 150, [7])
    await env.drain()
    assert len(env.answered) == 150


@cocotb.test()
async def same_cycle_commit_and_promotion(dut):
    """Two tags of one ID finish one to four cycles apart, so the second commits in the
    cycle it is promoted in some of the pairs."""
    env = Env(dut, SEED + 2, latency=None)
    await env.start()
    hits = {"count": 0}

    async def watch():
        order = dut.u_reasm.u_order
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(order.promote.value) and int(order.commit_valid_i.value) and \
                    int(order.promote_tag.value) == int(order.commit_tag_i.value):
                hits["count"] += 1

    cocotb.start_soon(watch())
    for pair in range(40):
        ident = env.rng.randrange(4)
        pieces = []
        for _ in range(2):
            piece = m.Piece(id=ident, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64),
                            size=6 if env.data_bytes == 64 else 5,
                            beats=1 if env.data_bytes == 64 else 2)
            env.add_piece(piece)
            pieces.append(piece)
        await env.run(100, until=lambda e: all(p.issued for p in pieces))
        await env.run(4)
        start = env.cycle + 2
        gap = pair % 4
        env.inject.append((start, pieces[0].completions[0]))
        env.inject.append((start + 1 + gap, pieces[1].completions[0]))
        await env.drain()
    assert hits["count"] > 0, "no same-cycle commit and promotion happened"
    dut._log.info("same-cycle commit and promotion: %d times", hits["count"])


@cocotb.test()
async def back_to_back_one_tag(dut):
    """Completions of one tag back to back at full rate, so each uses the forwarded write."""
    env = Env(dut, SEED + 3, rcb=64, order="issue", latency=(40, 40))
    await env.start()
    forwards = {"count": 0}

    async def watch():
        rmw = dut.u_reasm.u_rmw
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(rmw.use_x.value):
                forwards["count"] += 1

    cocotb.start_soon(watch())
    for _ in range(20):
        piece = m.make_mem_piece(env.rng, env.rng.randrange(8), env.data_bytes, 2048, 4096)
        env.add_piece(piece)
    await env.drain()
    assert forwards["count"] > 50, f"only {forwards['count']} forwarded completions"


@cocotb.test()
async def expiry_every_cycle(dut):
    """An expiry is offered in every cycle under full-rate completions, with some flushes."""
    env = Env(dut, SEED + 4, rcb=64, latency=(4, 200), quarantine_cycles=400)
    await env.start()

    def expire(env_):
        return (m.EXPIRE, env_.rng.randrange(env_.tags))

    def flush(env_):
        return (m.FLUSH, env_.rng.randrange(env_.tags)) if env_.rng.random() < 0.2 else None

    env.expire_source = expire
    env.flush_source = flush
    random_pieces(env, 400, list(range(16)), max_bytes=512)
    await env.run(200000, until=lambda e: e.outstanding == 0 and not e.issue_queue)
    env.expire_source = None
    env.flush_source = None
    await env.drain()
    timeouts = env.model.events["timeout"]
    assert timeouts > 20, f"only {timeouts} expiries hit waiting tags"
    dut._log.info("expiries that failed a tag: %d", timeouts)


def fault_piece(env, ident, fault):
    """A piece with one planted completion fault, or None if it cannot carry it."""
    rng = env.rng
    if fault in ("ur_cfg", "ca_cfg", "crs_cfg"):
        piece = m.make_cfg_piece(rng, ident)
    else:
        piece = m.make_mem_piece(rng, ident, env.data_bytes, 300, 2000)
    cpls = m.split_completions(rng, piece, env.memory, env.rcb)
    if fault in ("rcb_mid", "poison_mid") and len(cpls) < 3:
        return None
    middle = cpls[len(cpls) // 2]
    if fault == "rcb_mid":
        middle.end_byte -= 4
        middle.length -= 1
        middle.dws = middle.dws[:-1]
    elif fault == "bc_plus":
        middle.byte_count += 1
    elif fault == "bc_minus":
        middle.byte_count -= 1
    elif fault == "la_plus":
        middle.lower_addr = (middle.lower_addr + 1) & 0x7F
    elif fault == "la_minus":
        middle.lower_addr = (middle.lower_addr - 1) & 0x7F
    elif fault == "payload_over":
        cpls[-1].length += 1
        cpls[-1].dws = cpls[-1].dws + [0xDEADBEEF]
    elif fault == "poison_mid":
        middle.ep = True
    elif fault in ("ur", "ca", "crs_mem", "ur_cfg", "ca_cfg", "crs_cfg"):
        status = {"ur": m.UR, "ca": m.CA, "crs_mem": m.CRS, "ur_cfg": m.UR, "ca_cfg": m.CA,
                  "crs_cfg": m.CRS}[fault]
        cut = rng.randrange(len(cpls))
        cpl = cpls[cut]
        cpls = cpls[:cut] + [m.Completion(tag=-1, status=status, with_data=False, length=0,
                                          byte_count=cpl.byte_count, lower_addr=cpl.lower_addr,
                                          piece=piece)]
    elif fault == "tc":
        cpls.insert(0, m.Completion(tag=-1, tc=3, length=cpls[0].length,
                                    byte_count=cpls[0].byte_count,
                                    lower_addr=cpls[0].lower_addr, dws=cpls[0].dws, piece=piece))
    piece.completions = cpls
    return piece


FAULTS = ["rcb_mid", "bc_plus", "bc_minus", "la_plus", "la_minus", "payload_over", "poison_mid",
          "ur", "ca", "crs_mem", "ur_cfg", "ca_cfg", "crs_cfg", "tc", "good"]


async def run_faults(dut, seed, error_all_ones):
    env = Env(dut, seed, rcb=64, error_all_ones=error_all_ones, ready_prob=0.8,
              quarantine_cycles=100000)
    await env.start()
    planted = {}
    for round_ in range(4):
        for fault in FAULTS:
            piece = None
            while piece is None:
                piece = fault_piece(env, env.rng.randrange(8), fault)
            planted[fault] = planted.get(fault, 0) + 1
            env.add_piece(piece)
    # Unexpected completions: a tag out of range and a tag that is not waiting
    stray = m.Completion(tag=0, length=1, byte_count=4, lower_addr=0, dws=[1])
    env.inject.append((50, stray, 0x300))
    stray2 = m.Completion(tag=200, length=1, byte_count=4, lower_addr=0, dws=[2])
    env.inject.append((60, stray2))
    await env.drain()
    events = env.model.events
    for name in ("rcb", "byte_count", "lower_addr", "payload", "poisoned", "ur", "ca", "crs",
                 "malformed", "unexpected"):
        assert events[name] > 0, f"no {name} event was produced"
    dut._log.info("events: %s", events)


@cocotb.test()
async def check_failures(dut):
    """Every check failure, answered with SLVERR."""
    await run_faults(dut, SEED + 5, error_all_ones=False)


@cocotb.test()
async def check_failures_all_ones(dut):
    """Every check failure, answered as OKAY with all-ones data."""
    await run_faults(dut, SEED + 6, error_all_ones=True)


@cocotb.test()
async def latency(dut):
    """Final completion beat to first R beat with the ID at its head and R free."""
    env = Env(dut, SEED + 7, rcb=64, latency=(10, 10))
    await env.start()
    for _ in range(40):
        piece = m.make_mem_piece(env.rng, env.rng.randrange(4), env.data_bytes, 64, 512)
        env.add_piece(piece)
        await env.drain()
    worst = max(lat for _, lat in env.latencies)
    best = min(lat for _, lat in env.latencies)
    dut._log.info("latency from final completion beat to first R beat: %d to %d cycles", best,
                  worst)
    assert len(env.latencies) == 40
    # The block's budget is 8 cycles from the receive stream, and the parser's output register
    # is the first of them, so the engine has 7 from its own input.
    assert worst <= 7, f"latency {worst} cycles exceeds 7"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, a completion in the first cycle after reset, then traffic again."""
    env = Env(dut, SEED + 8, rcb=64, ready_prob=0.9)
    await env.start()
    random_pieces(env, 100, list(range(8)))
    await env.run(env.rng.randint(300, 900))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    env.reset_state()
    env.drive_idle()
    stray = m.Completion(tag=9, length=1, byte_count=4, lower_addr=0, dws=[3])
    env.cycle = 0
    env.inject.append((0, stray))
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    random_pieces(env, 100, list(range(8)))
    await env.drain()
    assert env.model.events["unexpected"] >= 1
    assert len(env.answered) == 100


@cocotb.test()
async def contained_and_flush(dut):
    """Flushes change only waiting tags, and every pick while contained answers with an error."""
    env = Env(dut, SEED + 9, rcb=64, latency=(20, 300))
    await env.start()

    def flush(env_):
        if env_.rng.random() < 0.05:
            return (m.FLUSH, env_.rng.randrange(env_.tags))
        return None

    env.flush_source = flush
    random_pieces(env, 150, list(range(8)), max_bytes=1024)
    await env.drain()
    env.flush_source = None
    assert any(p.fail == "flush" for p in env.answered), "no flush hit a waiting tag"
    env.contained = True
    random_pieces(env, 60, list(range(8)), max_bytes=1024)
    await env.drain()


@cocotb.test()
async def posted_barrier(dut):
    """Read data waits until the inbound posted writes received before it are visible."""
    env = Env(dut, SEED + 10, rcb=64, barrier=True, ready_prob=0.9)
    await env.start()
    random_pieces(env, 150, list(range(16)), max_bytes=1024)
    await env.drain()
    assert env.barrier_waits > 20, f"only {env.barrier_waits} pieces met a pending barrier"
    assert env.posted < 0x8000, "the posted count did not wrap"
    dut._log.info("pieces held at their barrier: %d", env.barrier_waits)


@cocotb.test()
async def one_id_one_beat_stream(dut):
    """Pieces of one beat on one ID, all done behind a late head, leave R at one per cycle."""
    env = Env(dut, SEED + 12, latency=None)
    await env.start()
    count = 32
    pieces = []
    for _ in range(count):
        piece = m.Piece(id=5, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64),
                        size=6 if env.data_bytes == 64 else 5, beats=1)
        env.add_piece(piece)
        pieces.append(piece)
    await env.run(400, until=lambda e: all(p.issued for p in pieces))
    start = env.cycle + 2
    for index, piece in enumerate(pieces[1:] + pieces[:1]):
        env.inject.append((start + index, piece.completions[0]))
    beats = []

    def watch(env_):
        if env_.get("rd_valid_o") and env_.rd_ready:
            beats.append(env_.cycle)
        return len(beats) == count

    await env.run(2000, until=watch)
    await env.drain()
    span = beats[-1] - beats[0] + 1
    dut._log.info("%d one-beat pieces of one ID left R in %d cycles", count, span)
    assert span == count, f"{count} beats took {span} cycles"


@cocotb.test()
async def issue_meets_pick(dut):
    """A tag of one ID issues in the cycles around the pick of the only other tag of that ID,
    so the new tag is sometimes linked in the very cycle the old head is picked, and then
    becomes the head itself."""
    env = Env(dut, SEED + 11, latency=None)
    await env.start()
    hits = {"count": 0}

    async def watch():
        order = dut.u_reasm.u_order
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(order.pick.value) and int(order.pick_is_tail.value) and \
                    int(order.link_valid_q.value) and \
                    int(order.pick_tag.value) == int(order.link_tail.value):
                hits["count"] += 1

    cocotb.start_soon(watch())
    def one_cell_piece(ident):
        return m.Piece(id=ident, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64),
                       size=6 if env.data_bytes == 64 else 5,
                       beats=1 if env.data_bytes == 64 else 2)

    for delay in range(24):
        ident = env.rng.randrange(4)
        first = one_cell_piece(ident)
        env.add_piece(first)
        await env.run(100, until=lambda e: first.issued)
        await env.run(3)
        env.inject.append((env.cycle + 1, first.completions[0]))
        await env.run(delay % 12)
        second = one_cell_piece(ident)
        env.add_piece(second)
        await env.run(100, until=lambda e: second.issued)
        env.inject.append((env.cycle + 2, second.completions[0]))
        await env.drain()
    assert hits["count"] > 0, "no issue met the pick of its chain's only tag"
    dut._log.info("issues that met the pick of the chain's tail: %d", hits["count"])


def flagged_piece(env, ident, fault):
    """A piece whose middle or final completion spans at least three beats and is flagged
    malformed on its eop beat, with its payload short, long or of the right length."""
    rng = env.rng
    piece = m.make_mem_piece(rng, ident, env.data_bytes, 600, 3000)
    cpls = m.split_completions(rng, piece, env.memory, env.rcb)
    piece.completions = cpls
    if fault == "good":
        return piece
    if len(cpls) < 3:
        return None
    target = cpls[-1] if fault.startswith("final") else cpls[len(cpls) // 2]
    if target.length <= 2 * env.lanes:
        return None
    target.malformed = True
    target.ep = rng.random() < 0.25
    if fault.endswith("short"):
        target.dws = target.dws[:-rng.randint(1, env.lanes)]
    elif fault.endswith("long"):
        surplus = rng.randint(1, 2 * env.lanes)
        target.dws = target.dws + [rng.getrandbits(32) for _ in range(surplus)]
    return piece


FLAGGED_FAULTS = ["mid_short", "mid_long", "mid_exact", "final_short", "final_long", "good"]


async def run_flagged(dut, seed, error_all_ones, rounds):
    env = Env(dut, seed, rcb=64, error_all_ones=error_all_ones, ready_prob=0.8,
              quarantine_cycles=100000)
    await env.start()
    planted = []
    for _ in range(rounds):
        for fault in FLAGGED_FAULTS:
            piece = None
            while piece is None:
                piece = flagged_piece(env, env.rng.randrange(8), fault)
            planted.append((fault, piece))
            env.add_piece(piece)
    # Flagged completions that meet no waiting tag: one out of range, one on a free tag
    dws = [env.rng.getrandbits(32) for _ in range(3 * env.lanes)]
    for when, tag_field in ((40, 0x300), (45, env.tags - 1)):
        stray = m.Completion(tag=tag_field % env.tags, length=len(dws), byte_count=4096,
                             lower_addr=0, dws=dws, malformed=True)
        env.inject.append((when, stray, tag_field))
    await env.drain()

    # The model fails every flagged piece and counts no engine event for the flag, and
    # drain has compared R beats, event counts, free cells and reservations with it
    for fault, piece in planted:
        if fault == "good":
            assert piece.fail is None, f"good piece tag {piece.tag} failed ({piece.fail})"
        else:
            assert piece.fail == "check" and piece.quarantine, \
                f"{fault} piece tag {piece.tag} ended with fail={piece.fail}"
    assert env.model.flagged_failures == (len(FLAGGED_FAULTS) - 1) * rounds
    for name in ("malformed", "payload", "byte_count", "lower_addr", "rcb"):
        assert env.dut_events[name] == 0, f"{env.dut_events[name]} {name} events"
    assert env.dut_events["unexpected"] >= 2
    dut._log.info("flagged pieces failed: %d, events: %s", env.model.flagged_failures,
                  env.dut_events)


@cocotb.test()
async def malformed_after_sop(dut):
    """Completions flagged malformed at eop fail their tag with SLVERR and free their cells."""
    await run_flagged(dut, SEED + 12, error_all_ones=False, rounds=4)


@cocotb.test()
async def malformed_after_sop_all_ones(dut):
    """Completions flagged malformed at eop fail their tag with OKAY and all-ones data."""
    await run_flagged(dut, SEED + 13, error_all_ones=True, rounds=4)


@cocotb.test()
async def expiry_before_first_completion(dut):
    """A reused tag queued behind a busy head fails by expiry or flush before its first
    completion and is then promoted, so its answer must not use its previous life's cells."""
    env = Env(dut, SEED + 14, rcb=64, latency=None, ready_prob=0.8)
    await env.start()

    def send(piece):
        for cpl in piece.completions:
            env.inject.append((env.cycle + 2, cpl))

    shots = []

    def one_shot(env_):
        return shots.pop() if shots else None

    for round_ in range(12):
        kind = m.EXPIRE if round_ % 3 != 2 else m.FLUSH
        all_ones = round_ % 2 == 1
        env.error_all_ones = all_ones
        await FallingEdge(dut.clk_i)
        dut.error_all_ones_i.value = int(all_ones)

        # First life of the tag, several cells long
        old = m.make_mem_piece(env.rng, env.rng.randrange(8), env.data_bytes, 1024, 4096)
        env.add_piece(old)
        await env.run(100, until=lambda e: old.issued)
        send(old)
        await env.drain()
        tag = old.tag
        assert old.answered and old.fail is None

        # A head that stays busy, then the same tag number behind it
        ident = env.rng.randrange(8, 16)
        head = m.make_mem_piece(env.rng, ident, env.data_bytes, 64, 1024)
        env.add_piece(head)
        await env.run(100, until=lambda e: head.issued)
        env.pool.remove(tag)
        env.pool.appendleft(tag)
        reused = m.make_mem_piece(env.rng, ident, env.data_bytes, 64, 2048)
        env.add_piece(reused)
        await env.run(100, until=lambda e: reused.issued)
        assert reused.tag == tag
        await env.run(env.rng.randint(2, 12))

        # The event meets the tag before any completion of it
        shots.append((kind, tag))
        if kind == m.EXPIRE:
            env.expire_source = one_shot
        else:
            env.flush_source = one_shot
        await env.run(200, until=lambda e: reused.done)
        env.expire_source = None
        env.flush_source = None
        want = "timeout" if kind == m.EXPIRE else "flush"
        assert reused.fail == want, f"tag {tag} ended with fail={reused.fail}, want {want}"
        await env.run(env.rng.randint(0, 20))
        assert not reused.answered, f"tag {tag} answered ahead of its ID's head"

        # The head finishes and promotes the failed tag, and drain checks its error beats,
        # free cells and reservations
        send(head)
        await env.drain()
        assert head.answered and reused.answered
    assert env.model.events["timeout"] == 8


@cocotb.test()
async def free_fifo_refill(dut):
    """Traffic spends every bank's fill counter, the cells come back, and later cells are
    taken from the free FIFOs only, each owned by one piece at a time."""
    env = Env(dut, SEED + 15, rcb=64, latency=(4, 300), ready_prob=0.7)
    await env.start()
    alloc = dut.u_reasm.u_alloc
    banks = len(alloc.fresh)
    index_bits = len(alloc.fifo_head) // banks
    bank_cells = env.cells // banks
    tally = {"fresh": 0, "recycled": 0, "late_fresh": 0}
    spent = {"done": False}
    owner = set()

    async def watch():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                continue
            fill = int(alloc.fill_q.value)
            fills = [(fill >> ((index_bits + 1) * b)) & ((1 << (index_bits + 1)) - 1)
                     for b in range(banks)]
            # A spilled row takes a second cell beside the first
            taken = []
            if int(alloc.take.value):
                taken.append(int(alloc.cell_o.value))
            if int(alloc.take_pair_i.value):
                taken.append(int(alloc.pair_cell_o.value))
            for cell in taken:
                bank = cell >> index_bits
                if cell in owner:
                    env.fail(f"cell {cell} handed out while owned")
                owner.add(cell)
                if fills[bank] < bank_cells:
                    tally["fresh"] += 1
                    if spent["done"]:
                        tally["late_fresh"] += 1
                else:
                    tally["recycled"] += 1
            if int(alloc.free_valid_i.value):
                cell = int(alloc.free_cell_i.value)
                if cell not in owner:
                    env.fail(f"cell {cell} freed while not owned")
                owner.remove(cell)
            if all(f >= bank_cells for f in fills):
                spent["done"] = True

    cocotb.start_soon(watch())
    rounds = 0
    while not spent["done"] and rounds < 6:
        random_pieces(env, 60, list(range(32)), cfg_share=0.02, flush_share=0.02)
        await env.drain()
        rounds += 1
    assert spent["done"], f"fill counters not spent after {rounds} rounds ({tally})"
    assert tally["fresh"] == env.cells, f"{tally['fresh']} never-used cells, want {env.cells}"
    assert not owner, f"{len(owner)} cells owned at idle"
    recycled_before = tally["recycled"]

    random_pieces(env, 120, list(range(32)), cfg_share=0.02, flush_share=0.02)
    await env.drain()
    assert tally["late_fresh"] == 0, f"{tally['late_fresh']} cells taken from a spent counter"
    assert tally["recycled"] - recycled_before > 2 * env.cells, \
        f"only {tally['recycled'] - recycled_before} recycled cells after the counters ran out"
    assert not owner, f"{len(owner)} cells owned at idle"
    dut._log.info("cells taken: %s", tally)


def write_fault_piece(env, ident, fault):
    """A configuration write whose completion carries one fault, or none."""
    piece = m.make_cfg_write_piece(env.rng, ident)
    if fault in ("ur", "ca", "crs"):
        status = {"ur": m.UR, "ca": m.CA, "crs": m.CRS}[fault]
        piece.completions = [m.Completion(tag=-1, status=status, with_data=False, length=0,
                                          byte_count=4, lower_addr=0, piece=piece)]
    elif fault == "with_data":
        piece.completions = [m.Completion(tag=-1, length=1, byte_count=4, lower_addr=0,
                                          dws=[env.rng.getrandbits(32)], piece=piece)]
    elif fault == "bc":
        piece.completions = [m.Completion(tag=-1, with_data=False, length=0, byte_count=8,
                                          lower_addr=0, piece=piece)]
    elif fault == "lost":
        piece.lost = True
    return piece


WRITE_FAULTS = ["good", "good", "ur", "ca", "crs", "with_data", "bc", "lost"]


async def run_cfg_writes(dut, seed, error_all_ones):
    env = Env(dut, seed, rcb=64, error_all_ones=error_all_ones, ready_prob=0.8,
              quarantine_cycles=2000)
    await env.start()
    lost = []

    def expire_lost(env_):
        ready = [p for p in lost if p.issued and not p.done and env_.cycle > p.issue_cycle + 400]
        return (m.EXPIRE, ready[0].tag) if ready else None

    env.expire_source = expire_lost
    writes = []
    for round_ in range(6):
        random_pieces(env, 20, list(range(8)), max_bytes=1024)
        for fault in WRITE_FAULTS:
            piece = write_fault_piece(env, 100 + len(writes), fault)
            if fault == "lost":
                lost.append(piece)
            env.add_piece(piece)
            writes.append((fault, piece))
    await env.drain()
    for fault, piece in writes:
        assert piece.answered, f"{fault} write not answered"
        want = {"good": None, "ur": "ur", "ca": "ca", "crs": "crs", "with_data": "check",
                "bc": "check", "lost": "timeout"}[fault]
        assert piece.fail == want, f"{fault} write ended with fail={piece.fail}"
    assert env.model.events["payload"] >= 6 and env.model.events["timeout"] == 6
    dut._log.info("configuration writes answered: %d, events: %s", len(writes), env.dut_events)


@cocotb.test()
async def cfg_writes(dut):
    """Configuration writes among reads: SC gives OKAY, UR, CA and CRS past its limit give
    SLVERR, a completion with data, a wrong Byte Count and a timeout give SLVERR."""
    await run_cfg_writes(dut, SEED + 16, error_all_ones=False)


@cocotb.test()
async def cfg_writes_all_ones(dut):
    """Configuration writes with error beats as OKAY: UR, CA and CRS past its limit give
    OKAY, the other failures still SLVERR."""
    await run_cfg_writes(dut, SEED + 17, error_all_ones=True)


@cocotb.test()
async def crs_retry(dut):
    """One configuration request at a time meets CRS up to five times with a limit of three.
    Vendor ID reads show CRS, the others are re-issued after their delay, stray completions
    in the delay are dropped, and some requests expire or are flushed in the delay."""
    env = Env(dut, SEED + 18, rcb=64, ready_prob=0.8, crs_visible=True, crs_limit=3,
              crs_delay=(30, 120), quarantine_cycles=1500)
    await env.start()
    shots = []

    def one_shot(env_):
        return shots.pop() if shots else None

    strays = 0
    outcomes = {}
    for round_ in range(36):
        kind = round_ % 4
        if kind == 0:
            piece = m.make_cfg_piece(env.rng, 1)
            piece.addr &= ~0xFFF
            piece.size = env.rng.choice([1, 2])
        elif kind == 1:
            piece = m.make_cfg_piece(env.rng, 2)
            piece.addr |= 0x100
        else:
            piece = m.make_cfg_write_piece(env.rng, 3)
        piece.crs_left = env.rng.choice([0, 1, 2, 3, 4, 5])
        env.add_piece(piece)
        random_pieces(env, 3, list(range(4, 12)), cfg_share=0, max_bytes=1024)
        await env.run(200, until=lambda e: piece.issued)
        event = env.rng.random()
        if piece.crs_left and event < 0.25:
            # A completion in the delay meets a tag that is not waiting
            await env.run(3000, until=lambda e: piece.in_retry or piece.done)
            if piece.in_retry:
                strays += 1
                env.inject.append((env.cycle + 1, m.Completion(
                    tag=piece.tag, with_data=False, length=0, byte_count=4, lower_addr=0)))
        elif piece.crs_left and event < 0.4:
            await env.run(3000, until=lambda e: piece.in_retry or piece.done)
            if piece.in_retry:
                shots.append((env.rng.choice([m.EXPIRE, m.FLUSH]), piece.tag))
                env.expire_source = one_shot if shots[-1][0] == m.EXPIRE else None
                env.flush_source = one_shot if shots[-1][0] == m.FLUSH else None
        await env.drain()
        env.expire_source = None
        env.flush_source = None
        shots.clear()
        outcomes[piece.fail or ("visible" if piece.crs_visible else "ok")] = \
            outcomes.get(piece.fail or ("visible" if piece.crs_visible else "ok"), 0) + 1
    dut._log.info("outcomes %s, waits %d, re-issues %d, strays %d", outcomes, env.crs_waits,
                  env.reissues, strays)
    assert env.reissues > 10 and env.crs_waits >= env.reissues
    assert outcomes.get("visible", 0) > 0 and outcomes.get("crs", 0) > 0
    assert outcomes.get("ok", 0) > 0 and strays > 0


@cocotb.test()
async def barrier_passing(dut):
    """A read held at its inbound posted barrier holds back neither other IDs nor reads whose
    completions carry RO, and containment answers a held read at once with an error."""
    env = Env(dut, SEED + 19, rcb=64, barrier="manual", latency=None, ready_prob=0.9)
    await env.start()
    env.posted = env.visible = 0x10

    def piece_of(ident, min_bytes=200):
        piece = m.make_mem_piece(env.rng, ident, env.data_bytes, min_bytes, 1024)
        env.add_piece(piece)
        return piece

    def send(piece, cpls, ro=False):
        for cpl in cpls:
            cpl.ro = ro
            env.inject.append((env.cycle + 2, cpl))

    for round_ in range(6):
        held = piece_of(1)
        behind = piece_of(1)
        other = piece_of(2, min_bytes=600)
        relaxed = piece_of(3)
        await env.run(200, until=lambda e: all(p.issued for p in (held, behind, other, relaxed)))
        assert len(other.completions) > 1
        # The other ID's first completions arrive before the inbound writes, its last with RO
        send(other, other.completions[:-1])
        await env.run(100)
        env.posted = (env.posted + 3) & 0xFFFF
        send(held, held.completions)
        await env.run(200, until=lambda e: held.done)
        send(other, other.completions[-1:], ro=True)
        send(relaxed, relaxed.completions, ro=True)
        send(behind, behind.completions)
        await env.run(400, until=lambda e: relaxed.answered and other.answered and behind.done)
        await env.run(20)
        assert not held.answered and not behind.answered, "a read passed its barrier"
        env.visible = env.posted
        await env.run(400, until=lambda e: held.answered and behind.answered)
        await env.drain()

    # Containment answers a held read without waiting
    held = piece_of(4)
    await env.run(200, until=lambda e: held.issued)
    env.posted = (env.posted + 1) & 0xFFFF
    send(held, held.completions)
    await env.run(400, until=lambda e: held.done)
    await env.run(50)
    assert not held.answered
    env.contained = True
    await env.drain()
    assert held.answered


# The engine's share of the block's latency budget. The parser's output register is cycle 1,
# so a final beat at the engine's input commits two cycles later, and a tag that enters an empty
# ready FIFO at its commit has its first R beat five cycles after that.
COMMIT_AFTER_FINAL = 2
R_AFTER_COMMIT = 5
PASS_LANE = 0
RELEASE_LANE = 2


def latest_first_beats(entries):
    """Latest first R beat of every read by the budget, with R free whenever no read ahead of it
    holds R. Each entry is (ready cycle, lane, piece). Reads reach R in ready FIFO order: by the
    cycle they become ready, and within one cycle a commit that passes the barrier goes ahead of
    a release from it. R carries one beat per cycle, and tags follow each other back to back."""
    latest = {}
    free_from = None
    for ready, _, piece in sorted(entries, key=lambda entry: entry[:2]):
        start = ready + R_AFTER_COMMIT
        if free_from is not None:
            start = max(start, free_from)
        latest[id(piece)] = start
        free_from = start + piece.beats
    return latest


def first_beats(env):
    return {id(piece): piece.final_eop_cycle + lat for piece, lat in env.latencies}


def check_first_beats(env, entries):
    """Fail on any read whose first R beat comes later than the budget allows, and return the
    worst lateness seen (0 or less when every read is in time)."""
    latest = latest_first_beats(entries)
    seen = first_beats(env)
    worst = None
    for _, lane, piece in entries:
        assert id(piece) in seen, f"tag {piece.tag} has no first R beat"
        late = seen[id(piece)] - latest[id(piece)]
        worst = late if worst is None else max(worst, late)
        assert late <= 0, (f"tag {piece.tag} (lane {lane}) first R beat at cycle "
                           f"{seen[id(piece)]}, {late} cycles after cycle {latest[id(piece)]}")
    return worst


class BarrierWatch:
    """Records, per tag, the cycle its commit reaches the barrier without being held and the
    cycle it goes on to the per-ID order on either output, the cycles of held commits, and the
    cycles in which a release and a passing commit meet."""

    def __init__(self):
        self.committed = {}
        self.held = []
        self.passed = {}
        self.released = {}
        self.beside = []

    def sample(self, env):
        get = env.get
        if get("u_reasm.u_barrier.commit_valid_i"):
            if get("u_reasm.u_barrier.commit_hold_i"):
                self.held.append(env.cycle)
            else:
                self.committed[get("u_reasm.u_barrier.commit_tag_i")] = env.cycle
        passing = get("u_reasm.u_barrier.pass_valid_o")
        releasing = get("u_reasm.u_barrier.release_valid_o")
        if passing:
            self.passed[get("u_reasm.u_barrier.pass_tag_o")] = env.cycle
        if releasing:
            self.released[get("u_reasm.u_barrier.release_tag_o")] = env.cycle
        if passing and releasing:
            self.beside.append(env.cycle)

    def check_direct(self, pieces):
        """Every read whose barrier has passed goes on to the chains in the cycle the budget
        gives its commit."""
        for piece in pieces:
            due = piece.final_eop_cycle + COMMIT_AFTER_FINAL
            assert self.passed.get(piece.tag) == due, \
                (f"tag {piece.tag} due at the chains in cycle {due}, reached them in cycle "
                 f"{self.passed.get(piece.tag)}")


async def run_until_answered(env, pieces, visible_at=None, watches=(), limit=200, hook=None):
    """Run until every piece is answered, with the posted writes turned visible in cycle
    visible_at, the hook called and every watch sampled each cycle, then drain."""

    def open_barrier(env_):
        if hook is not None:
            hook(env_)
        if env_.cycle == visible_at:
            env_.visible = env_.posted

    def sample(env_):
        for watch in watches:
            watch.sample(env_)
        return all(piece.answered for piece in pieces)

    await env.run(limit, until=sample, hook=open_barrier)
    await env.drain()


@cocotb.test()
async def held_read_beside_direct_stream(dut):
    """A read waits at its inbound posted barrier while one-beat reads of other IDs commit past
    it in every cycle. Once its posted writes are visible, the barrier must release it at once
    even though direct commits keep arriving, every commit of the stream must still go on to
    the chains in its own cycle, and every read must reach R within the budget whenever no read
    ahead of it holds R."""
    env = Env(dut, SEED + 20, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10

    held = line_piece(env, 1)
    env.add_piece(held)
    stream = [line_piece(env, 2 + index % 14) for index in range(80)]
    for piece in stream:
        env.add_piece(piece)
    await env.run(600, until=lambda e: held.issued and all(p.issued for p in stream))

    env.posted += 1
    answer(env, held)
    await env.run(100, until=lambda e: held.done)
    await env.run(10)
    assert not held.answered, "the read passed its barrier"

    # One completion per cycle, with RO so that it passes the barrier, and the posted writes
    # turn visible in the middle of the stream
    start = env.cycle + 2
    visible_at = start + 20
    for index, piece in enumerate(stream):
        piece.completions[0].ro = True
        env.inject.append((start + index, piece.completions[0]))
    watch = BarrierWatch()
    await run_until_answered(env, [held, *stream], visible_at, [watch], limit=600)

    around = [c for c in watch.committed.values() if visible_at - 4 <= c <= visible_at + 4]
    release = watch.released.get(held.tag)
    dut._log.info("held read released %s cycles after its barrier opened, %d direct commits in "
                  "the 9 cycles around, %d beside the release", None if release is None else
                  release - visible_at, len(around), len(watch.beside))
    assert len(around) == 9, "the direct commits did not run through the release"
    assert watch.beside, "no direct commit met the release"
    assert release == visible_at, f"held read released at {release}, barrier opened at {visible_at}"
    watch.check_direct(stream)

    entries = [(p.final_eop_cycle + COMMIT_AFTER_FINAL, PASS_LANE, p) for p in stream]
    entries.append((visible_at, RELEASE_LANE, held))
    worst = check_first_beats(env, entries)
    dut._log.info("first R beats at most %d cycles past the budget", worst)


@cocotb.test()
async def release_meets_direct_commit(dut):
    """A read released from its barrier meets a line read of another ID that commits past the
    barrier from two cycles before the release to two cycles after it, with nothing else on R.
    Both must keep the budget wherever no read ahead of them holds R, so when they meet in one
    cycle the passing read goes to R first and the released read right behind it."""
    env = Env(dut, SEED + 25, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    worst = []
    for offset in range(-2, 3):
        held = line_piece(env, 1)
        direct = line_piece(env, 2)
        env.add_piece(held)
        env.add_piece(direct)
        await env.run(200, until=lambda e: held.issued and direct.issued)
        env.posted = (env.posted + 1) & 0xFFFF
        answer(env, held)
        await env.run(100, until=lambda e: held.done)
        await env.run(10)
        assert not held.answered, "the read passed its barrier"

        # The input is idle, so the direct read's completion is taken one beat per cycle from
        # the cycle it is offered
        offered = env.cycle + 4
        cpl_beats = -(-len(direct.completions[0].dws) // env.lanes)
        final_at = offered + cpl_beats - 1
        visible_at = final_at + COMMIT_AFTER_FINAL + offset
        direct.completions[0].ro = True
        env.inject.append((offered, direct.completions[0]))
        watch = BarrierWatch()
        await run_until_answered(env, [held, direct], visible_at, [watch])
        assert direct.final_eop_cycle == final_at, "the direct read's beats were not taken at once"
        assert watch.released.get(held.tag) == visible_at, \
            f"offset {offset}: held read released at {watch.released.get(held.tag)}"
        watch.check_direct([direct])
        assert (visible_at in watch.beside) == (offset == 0), \
            f"offset {offset}: release and direct commit met in cycles {watch.beside}"
        worst.append(check_first_beats(env, [
            (direct.final_eop_cycle + COMMIT_AFTER_FINAL, PASS_LANE, direct),
            (visible_at, RELEASE_LANE, held)]))
        # A release in the same cycle or later never holds R ahead of the passing read
        latency = first_beats(env)[id(direct)] - direct.final_eop_cycle
        assert offset < 0 or latency <= COMMIT_AFTER_FINAL + R_AFTER_COMMIT, \
            f"offset {offset}: direct read took {latency} cycles"
    dut._log.info("first R beats at most %s cycles past the budget, per offset -2 to 2", worst)


class FirstReadWatch:
    """Counts the first cell reads of pieces, and those made in a cycle that writes the
    second row of a cell."""

    def __init__(self):
        self.armed = False
        self.first_reads = 0
        self.beside_second_row = 0

    def sample(self, env):
        sequencer = "u_reasm.u_sequencer"
        if self.armed and env.get(f"{sequencer}.go_want"):
            self.armed = False
            if env.get(f"{sequencer}.reads"):
                self.first_reads += 1
                if env.get("u_reasm.u_buffer.write_valid_i") and \
                        env.get("u_reasm.u_buffer.write_row_i"):
                    self.beside_second_row += 1
        if env.get(f"{sequencer}.load"):
            self.armed = True


@cocotb.test()
async def first_read_beside_second_row(dut):
    """Reads of one to four 32-byte beats on 16 IDs complete back to back, so every piece's
    first R beat is due either by the budget or in the cycle after the piece ahead of it, and
    many first cell reads fall in a cycle that writes the second row of another read's cell.
    No first R beat may come later than that."""
    env = Env(dut, SEED + 40, latency=None)
    await env.start()
    watch = FirstReadWatch()
    worst = []
    for _ in range(8):
        pieces = [m.Piece(id=ident, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64), size=5,
                          beats=env.rng.randint(1, 4)) for ident in range(16)]
        for piece in pieces:
            env.add_piece(piece)
        await env.run(200, until=lambda e: all(p.issued for p in pieces))
        start = env.cycle + 2
        for piece in pieces:
            for cpl in piece.completions:
                env.inject.append((start, cpl))
        await run_until_answered(env, pieces, watches=[watch], limit=400)
        worst.append(check_first_beats(
            env, [(p.final_eop_cycle + COMMIT_AFTER_FINAL, PASS_LANE, p) for p in pieces]))
    dut._log.info("%d of %d first cell reads beside a second-row write, first R beats at most "
                  "%d cycles past the budget", watch.beside_second_row, watch.first_reads,
                  max(worst))
    assert env.data_bytes == 32, "the case needs cells of two rows"
    assert watch.beside_second_row >= 10, \
        f"only {watch.beside_second_row} first reads met a second-row write"


class ReadyFifoCounts:
    """Counts the cycles in which the ready FIFO takes a commit, a promotion and a release, and
    those in which three tags spill to its banks, and keeps the most tags stored there."""

    def __init__(self):
        self.three_pushes = 0
        self.three_spills = 0
        self.most_stored = 0

    def sample(self, env):
        order = "u_reasm.u_order"
        if env.get(f"{order}.push_commit") and env.get(f"{order}.push_promote") and \
                env.get(f"{order}.push_release"):
            self.three_pushes += 1
        if env.get(f"{order}.u_ready.spill_valid") >> 2 & 1:
            self.three_spills += 1
        self.most_stored = max(self.most_stored, env.get(f"{order}.u_ready.stored_q"))


@cocotb.test()
async def releases_beside_commits_and_promotions(dut):
    """Six held reads are released on consecutive cycles while one-beat reads of other IDs
    commit past the barrier in every cycle and every pop promotes a done successor, with tags
    waiting in the ready FIFO's banks. Three tags then enter the FIFO in one cycle and all
    three go to the banks. Each release must come in its own cycle, each passing commit must
    go on to the chains in its own cycle, and every read must leave R with its data in per-ID
    order."""
    env = Env(dut, SEED + 26, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    heads = [line_piece(env, 10 + index) for index in range(16)]
    successors = [line_piece(env, 10 + index) for index in range(16)]
    held = [line_piece(env, 40 + index) for index in range(6)]
    stream = [line_piece(env, 50 + index) for index in range(30)]
    pieces = heads + successors + held + stream
    for piece in pieces:
        env.add_piece(piece)
    await env.run(600, until=lambda e: all(p.issued for p in pieces))

    # Both reads of every chain finish while R is held, so the heads pile up in the FIFO
    env.ready_prob = 0.0
    for index, piece in enumerate(heads + successors):
        env.inject.append((env.cycle + 2 + index, piece.completions[0]))
    await env.run(400, until=lambda e: all(p.done for p in heads + successors))
    env.posted = (env.posted + 1) & 0xFFFF
    for index, piece in enumerate(held):
        env.inject.append((env.cycle + 2 + index, piece.completions[0]))
    await env.run(200, until=lambda e: all(p.done for p in held))
    await env.run(10)
    assert not any(p.answered for p in held), "a read passed its barrier"

    start = env.cycle + 2
    resume_at = start + COMMIT_AFTER_FINAL
    visible_at = start + 6
    for index, piece in enumerate(stream):
        piece.completions[0].ro = True
        env.inject.append((start + index, piece.completions[0]))
    watch = BarrierWatch()
    counts = ReadyFifoCounts()

    def resume(env_):
        if env_.cycle == resume_at:
            env_.ready_prob = 1.0

    await run_until_answered(env, pieces, visible_at, [watch, counts], limit=1000, hook=resume)
    dut._log.info("cycles with three pushes %d, with three spills %d, at most %d tags in the "
                  "banks", counts.three_pushes, counts.three_spills, counts.most_stored)
    for index, piece in enumerate(held):
        assert watch.released.get(piece.tag) == visible_at + index, \
            f"held read {index} released at {watch.released.get(piece.tag)}"
    watch.check_direct(stream)
    assert len(watch.beside) == len(held), f"releases beside commits in cycles {watch.beside}"
    assert counts.three_spills >= 3, f"only {counts.three_spills} cycles spilled three tags"


class TailPickWatch:
    """Records the picks of a chain's tail that meet a link or an issue: a tag linked to its
    ID's old tail as that tail is picked on the same ID (``link_same``) or, being stale, on
    another ID (``link_stale``), and a tag issued on the ID whose tail is picked
    (``issue``)."""

    def __init__(self, dut):
        self.seen = []
        cocotb.start_soon(self.watch(dut))

    async def watch(self, dut):
        order = dut.u_reasm.u_order
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value) or not int(order.pick.value):
                continue
            tag = int(order.pick_tag.value)
            pick_id = int(order.pick_id.value)
            if int(order.link_valid_q.value) and int(order.link_tail.value) == tag:
                same = int(order.link_id_q.value) == pick_id
                self.seen.append(("link_same" if same else "link_stale", tag))
            if int(order.tail_pick.value) and int(order.chain_issue.value) and \
                    int(order.issue_id_i.value) == pick_id:
                self.seen.append(("issue", tag))

    def count(self, kind, tag):
        return self.seen.count((kind, tag))


def line_piece(env, ident):
    return m.Piece(id=ident, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64),
                   size=6 if env.data_bytes == 64 else 5,
                   beats=1 if env.data_bytes == 64 else 2)


async def issue_line(env, ident, tag=None):
    """Issue one line on the ID, on the given tag once the tracker has freed it."""
    if tag is not None:
        await env.run(200, until=lambda e: tag in e.pool)
        env.pool.remove(tag)
        env.pool.appendleft(tag)
    piece = line_piece(env, ident)
    env.add_piece(piece)
    await env.run(100, until=lambda e: piece.issued)
    assert tag is None or piece.tag == tag
    return piece


def answer(env, piece):
    env.inject.append((env.cycle + 1, piece.completions[0]))


async def answered(env, piece):
    await env.run(200, until=lambda e: piece.answered)


async def issue_and_answer_fillers(env, pieces, fillers):
    """Issue every piece, then offer the completions of the fillers together."""
    for piece in pieces:
        env.add_piece(piece)
    await env.run(8000, until=lambda e: all(p.issued for p in pieces))
    start = env.cycle + 2
    for piece in fillers:
        for cpl in piece.completions:
            env.inject.append((start, cpl))
    await env.run(8000, until=lambda e: all(p.done for p in fillers))


async def add_line(env, ident, fillers):
    """One more line of the ID, issued and answered, kept with the fillers."""
    extra = line_piece(env, ident)
    env.add_piece(extra)
    fillers.append(extra)
    await env.run(400, until=lambda e: extra.issued)
    answer(env, extra)
    await env.run(400, until=lambda e: extra.done)


async def meet_pick(env, watch, kind, head, ident, delay):
    """Answer the head and issue a tag on the ID some cycles later, and wait for the head's
    answer. Over delays of 0 to 11 the issue and the link of the new tag sweep across the pick
    of the head. Returns the new piece and whether the watch saw a meeting of the kind on the
    head's tag."""
    await env.run(3)
    before = watch.count(kind, head.tag)
    answer(env, head)
    await env.run(delay)
    new = await issue_line(env, ident)
    await answered(env, head)
    return new, watch.count(kind, head.tag) > before


@cocotb.test()
async def tail_pick_link_then_reuse(dut):
    """A tag is linked in the cycle its ID's only tag is picked, and the picked tag is then
    issued again behind a head of another ID. Its old life must leave it no successor and no
    done flag, so it is answered once, only after its own completion, and a later read of
    its new ID still becomes that ID's head."""
    env = Env(dut, SEED + 20, latency=None)
    await env.start()
    watch = TailPickWatch(dut)
    met = 0
    for delay in range(12):
        first_id, other_id = env.rng.sample(range(8), 2)
        old = await issue_line(env, first_id)
        new, hit = await meet_pick(env, watch, "link_same", old, first_id, delay)
        met += hit
        answer(env, new)
        await answered(env, new)

        head = await issue_line(env, other_id)
        reused = await issue_line(env, other_id, tag=old.tag)
        answer(env, head)
        await answered(env, head)
        await env.run(20)
        assert not reused.answered, f"tag {reused.tag} answered before its completion"
        answer(env, reused)
        await answered(env, reused)
        later = await issue_line(env, other_id)
        answer(env, later)
        await answered(env, later)
        await env.drain()
    dut._log.info("links that met the pick of their old tail: %d of 12", met)
    assert met > 0, "no link met the pick of its old tail"


@cocotb.test()
async def tail_pick_link_keeps_id_open(dut):
    """The pick of an ID's tail closes the ID in the cycle a new tag of that ID is linked and
    opens it. The ID must stay open, so a third tag of the ID, answered first, waits behind
    the new head."""
    env = Env(dut, SEED + 21, latency=None)
    await env.start()
    watch = TailPickWatch(dut)
    met = 0
    for delay in range(12):
        ident = env.rng.randrange(8)
        old = await issue_line(env, ident)
        new, hit = await meet_pick(env, watch, "link_same", old, ident, delay)
        met += hit
        third = await issue_line(env, ident)
        answer(env, third)
        await env.run(30)
        assert not third.answered, f"tag {third.tag} passed the head of ID {ident}"
        answer(env, new)
        await env.drain()
    dut._log.info("links that met the pick of their old tail: %d of 12", met)
    assert met > 0, "no link met the pick of its old tail"


@cocotb.test()
async def stale_tail_pick_meets_link(dut):
    """An ID's last tag is picked and issued again on a second ID, and a tag of the first ID
    is linked in the cycle that stale tail is picked on the second ID. The new tag must head
    the first ID, and the pick must close the second ID only."""
    env = Env(dut, SEED + 22, latency=None)
    await env.start()
    watch = TailPickWatch(dut)
    met = 0
    for delay in range(12):
        first_id, other_id = env.rng.sample(range(8), 2)
        old = await issue_line(env, first_id)
        answer(env, old)
        await answered(env, old)
        reused = await issue_line(env, other_id, tag=old.tag)
        new, hit = await meet_pick(env, watch, "link_stale", reused, first_id, delay)
        met += hit

        third = await issue_line(env, first_id)
        fourth = await issue_line(env, other_id)
        answer(env, fourth)
        await answered(env, fourth)
        answer(env, third)
        await env.run(30)
        assert not third.answered, f"tag {third.tag} passed the head of ID {first_id}"
        answer(env, new)
        await env.drain()
    dut._log.info("links that met the pick of a stale tail: %d of 12", met)
    assert met > 0, "no link met the pick of a stale tail"


@cocotb.test()
async def tail_pick_meets_issue(dut):
    """A tag issues on an ID in the cycle that ID's tail is picked, so the ID is closed by
    the time the tag is linked. The tag must become the head and be answered."""
    env = Env(dut, SEED + 23, latency=None)
    await env.start()
    watch = TailPickWatch(dut)
    met = 0
    for delay in range(12):
        ident = env.rng.randrange(8)
        old = await issue_line(env, ident)
        new, hit = await meet_pick(env, watch, "issue", old, ident, delay)
        met += hit
        answer(env, new)
        await answered(env, new)
        later = await issue_line(env, ident)
        answer(env, later)
        await env.drain()
    dut._log.info("issues that met the pick of their ID's tail: %d of 12", met)
    assert met > 0, "no issue met the pick of its ID's tail"


@cocotb.test()
async def ready_fifo_banks_stream(dut):
    """Done tags pile up in the ready FIFO while R is held, so most of them wait in its RAM
    banks, and tags of one ID are promoted behind them. Once R is free again every tag leaves
    in per-ID order and one a cycle, because the front is refilled a cycle ahead."""
    env = Env(dut, SEED + 24, latency=None)
    await env.start()
    deepest = {"stored": 0}

    async def watch():
        ready = dut.u_reasm.u_order.u_ready
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.rst_ni.value):
                deepest["stored"] = max(deepest["stored"], int(ready.stored_q.value))

    cocotb.start_soon(watch())
    chain_id = 200
    pieces = []
    for index in range(48):
        ident = chain_id if index % 6 == 5 else index
        piece = line_piece(env, ident)
        env.add_piece(piece)
        pieces.append(piece)
    await env.run(400, until=lambda e: all(p.issued for p in pieces))

    env.ready_prob = 0.0
    for index, piece in enumerate(pieces):
        env.inject.append((env.cycle + 2 + index, piece.completions[0]))
    await env.run(400, until=lambda e: all(p.done for p in pieces))
    await env.run(20)
    assert deepest["stored"] >= 16, f"only {deepest['stored']} tags waited in the banks"

    env.ready_prob = 1.0
    beats = []

    def watch_r(env_):
        if env_.get("rd_valid_o") and env_.rd_ready:
            beats.append(env_.cycle)
        return len(beats) == len(pieces)

    await env.run(400, until=watch_r)
    await env.drain()
    span = beats[-1] - beats[0] + 1
    dut._log.info("%d tags waited in the banks at most, %d one-beat pieces left R in %d cycles",
                  deepest["stored"], len(pieces), span)
    assert span == len(pieces), f"{len(pieces)} beats took {span} cycles"


@cocotb.test()
async def cfg_write_ahead_of_head_read(dut):
    """A configuration write is released from its barrier in the cycle a one-beat read of
    another ID commits past it, and a one-beat read of a third ID commits in the next cycle,
    behind the write in the ready FIFO. The write takes a pop and no R beat, and no read ahead
    of the second read holds R in the last cycle of its budget, so its first R beat must come
    by then."""
    env = Env(dut, SEED + 27, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    lateness = []
    for round_ in range(3):
        write = m.make_cfg_write_piece(env.rng, 3 + 3 * round_)
        first = line_piece(env, 4 + 3 * round_)
        second = line_piece(env, 5 + 3 * round_)
        for piece in (write, first, second):
            env.add_piece(piece)
        await env.run(200, until=lambda e: all(p.issued for p in (write, first, second)))
        env.posted = (env.posted + 1) & 0xFFFF
        answer(env, write)
        await env.run(100, until=lambda e: write.done)
        await env.run(10)
        assert not write.answered, "the write passed its barrier"

        offered = env.cycle + 4
        visible_at = offered + COMMIT_AFTER_FINAL
        for index, piece in enumerate((first, second)):
            piece.completions[0].ro = True
            env.inject.append((offered + index, piece.completions[0]))
        watch = BarrierWatch()
        await run_until_answered(env, [write, first, second], visible_at, [watch])
        assert (first.final_eop_cycle, second.final_eop_cycle) == (offered, offered + 1), \
            "the reads' completions were not taken at once"
        assert watch.released.get(write.tag) == visible_at, \
            f"write released at {watch.released.get(write.tag)}, barrier opened at {visible_at}"
        watch.check_direct([first, second])

        seen = first_beats(env)
        latest = max(second.final_eop_cycle + COMMIT_AFTER_FINAL + R_AFTER_COMMIT,
                     seen[id(first)] + first.beats)
        lateness.append(seen[id(second)] - latest)
        dut._log.info("round %d: first read's R beat %d cycles after its final beat, second "
                      "read's %d cycles, %d past the budget", round_,
                      seen[id(first)] - first.final_eop_cycle,
                      seen[id(second)] - second.final_eop_cycle, lateness[-1])
    assert max(lateness) <= 0, f"second read's first R beat past the budget by {lateness} cycles"


class WriteAnswerWatch:
    """Counts the answers of a configuration write while a read chain of the same AXI ID is
    open, and among them the answers that meet the link of a read of that ID."""

    def __init__(self, dut):
        self.open_answers = 0
        self.link_answers = 0
        self.ident = None
        cocotb.start_soon(self.watch(dut))

    async def watch(self, dut):
        order = dut.u_reasm.u_order
        sequencer = dut.u_reasm.u_sequencer
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if (self.ident is None or not int(dut.rst_ni.value)
                    or not int(sequencer.answer_fire.value)):
                continue
            if (int(order.open_q.value) >> self.ident) & 1:
                self.open_answers += 1
                if int(order.link_valid_q.value) and int(order.link_id_q.value) == self.ident:
                    self.link_answers += 1


@cocotb.test()
async def cfg_write_beside_read_chain(dut):
    """A configuration write and an unanswered read share an AXI ID, and the write is answered
    first. The write joins no chain, so its answer must leave the read the open tail of the ID,
    and a later read of the ID, issued in the cycles around that answer and answered at once,
    must wait behind it."""
    env = Env(dut, SEED + 28, latency=None)
    await env.start()
    watch = WriteAnswerWatch(dut)
    for delay in range(12):
        ident = env.rng.randrange(8)
        watch.ident = ident
        head = await issue_line(env, ident)
        write = m.make_cfg_write_piece(env.rng, ident)
        env.add_piece(write)
        await env.run(100, until=lambda e: write.issued)
        await env.run(3)
        answer(env, write)
        await env.run(delay)
        later = await issue_line(env, ident)
        answer(env, later)
        await env.run(200, until=lambda e: write.answered)
        await env.run(30)
        assert not later.answered, f"tag {later.tag} passed the open read of ID {ident}"
        answer(env, head)
        await env.drain()
        assert head.answered and later.answered
    dut._log.info("write answers with the ID open: %d of 12, %d of them beside a link",
                  watch.open_answers, watch.link_answers)
    assert watch.open_answers == 12, "a write was not answered while its ID was open"
    assert watch.link_answers > 0, "no write answer met the link of a read of its ID"


@cocotb.test()
async def release_meets_own_promotion(dut):
    """The second read of an ID waits at its barrier while the head of the ID commits past it.
    The barrier opens from two cycles before the head's pick to two cycles after it, so at one
    offset the release meets the promotion of its own tag. The read must enter the ready FIFO
    once and reach R right behind the head or within the budget of its release."""
    env = Env(dut, SEED + 29, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    met = {"count": 0}

    async def watch_order():
        order = dut.u_reasm.u_order
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.rst_ni.value) and int(order.release_promoted.value):
                met["count"] += 1

    cocotb.start_soon(watch_order())
    for offset in range(-2, 3):
        ident = env.rng.randrange(8)
        head = line_piece(env, ident)
        held = line_piece(env, ident)
        env.add_piece(head)
        env.add_piece(held)
        await env.run(200, until=lambda e: head.issued and held.issued)
        env.posted = (env.posted + 1) & 0xFFFF
        answer(env, held)
        await env.run(100, until=lambda e: held.done)
        await env.run(10)

        # The head commits two cycles after its final beat and is popped in the next cycle
        offered = env.cycle + 4
        picked_at = offered + COMMIT_AFTER_FINAL + 1
        visible_at = picked_at + offset
        head.completions[0].ro = True
        env.inject.append((offered, head.completions[0]))
        watch = BarrierWatch()
        before = met["count"]
        await run_until_answered(env, [head, held], visible_at, [watch])
        assert head.final_eop_cycle == offered, "the head's completion was not taken at once"
        assert watch.released.get(held.tag) == visible_at, \
            f"offset {offset}: read released at {watch.released.get(held.tag)}"
        assert (met["count"] > before) == (offset == 0), \
            f"offset {offset}: release and promotion of one tag met {met['count'] - before} times"
        seen = first_beats(env)
        entered = max(visible_at, picked_at)
        latest = max(entered + R_AFTER_COMMIT, seen[id(head)] + head.beats)
        assert seen[id(held)] <= latest, \
            f"offset {offset}: held read's first R beat at {seen[id(held)]}, due by {latest}"


def event_list_source(events):
    """An expiry or flush source that offers the events put in the list, one at a time."""
    return lambda env_: events.pop() if events else None


@cocotb.test()
async def reused_tag_relaxed_completion(dut):
    """A read's first completion, without RO, takes a posted number that is not visible yet,
    and the read then expires. Its tag is issued again for a read whose only completion has
    RO. That read waits for no posted write, so it must be answered while the barrier of the
    tag's previous life is still closed."""
    env = Env(dut, SEED + 30, rcb=64, barrier="manual", latency=None, quarantine_cycles=50)
    await env.start()
    env.posted = env.visible = 0x10
    shots = []
    env.expire_source = event_list_source(shots)
    for round_ in range(4):
        old = m.make_mem_piece(env.rng, 1, env.data_bytes, 1024, 2048)
        env.add_piece(old)
        await env.run(200, until=lambda e: old.issued)
        assert len(old.completions) > 1
        env.posted = (env.posted + 1) & 0xFFFF
        answer(env, old)
        await env.run(20)
        shots.append((m.EXPIRE, old.tag))
        await env.run(200, until=lambda e: old.answered)
        assert old.fail == "timeout"

        reused = await issue_line(env, 2, tag=old.tag)
        reused.completions[0].ro = True
        answer(env, reused)
        await env.run(100, until=lambda e: reused.answered)
        env.visible = env.posted
        await env.drain()


@cocotb.test()
async def release_after_short_hold(dut):
    """A read is held at its commit and its posted writes become visible one, two or four cycles
    later. It is released once it is at the output of the barrier queue with its barrier
    passed, and it reaches the output three cycles after its commit where the queue sits in a
    RAM (256 tags or more) and one cycle after where the queue is flops."""
    env = Env(dut, SEED + 31, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    reach = 3 if env.tags >= 256 else 1
    for delay in (1, 2, 4, 1, 2, 4):
        held = line_piece(env, 1)
        env.add_piece(held)
        await env.run(200, until=lambda e: held.issued)
        env.posted = (env.posted + 1) & 0xFFFF
        offered = env.cycle + 4
        cpl_beats = -(-len(held.completions[0].dws) // env.lanes)
        committed = offered + cpl_beats - 1 + COMMIT_AFTER_FINAL
        visible_at = committed + delay
        env.inject.append((offered, held.completions[0]))
        watch = BarrierWatch()
        await run_until_answered(env, [held], visible_at, [watch])
        assert watch.held == [committed], \
            f"held commits in cycles {watch.held}, due in cycle {committed}"
        want = max(visible_at, committed + reach)
        assert watch.released.get(held.tag) == want, \
            (f"barrier opened {delay} cycles after the commit, released in cycle "
             f"{watch.released.get(held.tag)}, due in cycle {want}")


class WriteWatch:
    """Records, per configuration write tag, the cycle its answer is first offered, the cycle it
    is taken and its response, and the cycles in which an answer is taken beside a pop of the
    ready FIFO."""

    def __init__(self):
        self.offered = {}
        self.taken = {}
        self.resp = {}
        self.beside_pop = []

    def sample(self, env):
        get = env.get
        if not get("cfg_wr_done_valid_o"):
            return
        tag = get("u_reasm.u_sequencer.answer_tag_q")
        self.offered.setdefault(tag, env.cycle)
        if get("cfg_wr_done_ready_i"):
            self.taken[tag] = env.cycle
            self.resp[tag] = get("cfg_wr_done_resp_o")
            if get("u_reasm.u_sequencer.ready_pop_o"):
                self.beside_pop.append(env.cycle)


class PromptDevice:
    """Sends the completion of each of the given pieces in the cycle after it issues, ahead of
    the completions already queued."""

    def __init__(self, pieces):
        self.waiting = list(pieces)

    def sample(self, env):
        for piece in [p for p in self.waiting if p.issued]:
            self.waiting.remove(piece)
            env.inject.appendleft((env.cycle + 1, piece.completions[0]))


async def held_read(env, ident):
    """A one-line read on the ID, complete and held at a posted write that is not visible yet."""
    piece = line_piece(env, ident)
    env.add_piece(piece)
    await env.run(200, until=lambda e: piece.issued)
    env.posted = (env.posted + 1) & 0xFFFF
    answer(env, piece)
    await env.run(100, until=lambda e: piece.done)
    return piece


async def issued_write(env, ident):
    write = m.make_cfg_write_piece(env.rng, ident)
    env.add_piece(write)
    await env.run(200, until=lambda e: write.issued)
    return write


@cocotb.test()
async def cfg_write_beside_release(dut):
    """A read of the write's AXI ID is released from its barrier while a configuration write
    commits past the barrier, from two cycles before the release to two cycles after it. The
    write's answer meets the release, the read's pop and its stream. It must be offered in the
    cycle after the write's commit, and the read must keep its budget, because the write takes
    no pop of the ready FIFO and no cycle of R."""
    env = Env(dut, SEED + 32, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    writes = WriteWatch()
    for offset in range(-2, 3):
        held = await held_read(env, 1)
        write = await issued_write(env, 1)
        await env.run(10)
        assert not held.answered, "the read passed its barrier"

        # The write's one-beat completion carries RO, so it passes the barrier at its commit
        offered = env.cycle + 4
        committed = offered + COMMIT_AFTER_FINAL
        visible_at = committed - offset
        write.completions[0].ro = True
        env.inject.append((offered, write.completions[0]))
        watch = BarrierWatch()
        await run_until_answered(env, [held, write], visible_at, [watch, writes])
        assert write.final_eop_cycle == offered, "the write's completion was not taken at once"
        watch.check_direct([write])
        assert watch.released.get(held.tag) == visible_at, \
            f"offset {offset}: read released at {watch.released.get(held.tag)}"
        assert writes.offered.get(write.tag) == committed + 1, \
            f"offset {offset}: write committed in cycle {committed}, answer offered in cycle " \
            f"{writes.offered.get(write.tag)}"
        assert (visible_at in watch.beside) == (offset == 0), \
            f"offset {offset}: release and the write's commit met in cycles {watch.beside}"
        check_first_beats(env, [(visible_at, RELEASE_LANE, held)])
    dut._log.info("write answers taken beside a pop in cycles %s", writes.beside_pop)
    assert writes.beside_pop, "no write answer was taken beside a pop"


@cocotb.test()
async def cfg_writes_back_to_back(dut):
    """Configuration writes follow each other, each issued as soon as the one before it is
    answered and each answered by its device at once, while one-beat reads of other IDs commit
    in every cycle that the writes leave free. Every write must be answered in the cycle after
    its commit and every read must keep its budget, so a write between two reads never delays
    the second."""
    env = Env(dut, SEED + 33, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    stream = [line_piece(env, 2 + index % 14) for index in range(120)]
    for piece in stream:
        env.add_piece(piece)
    await env.run(800, until=lambda e: all(p.issued for p in stream))
    writes = [m.make_cfg_write_piece(env.rng, 1 + index % 2) for index in range(6)]
    for write in writes:
        env.add_piece(write)

    # The reads' completions carry RO, and each write's completion goes ahead of the stream's
    # next one in the cycle after the write issues
    start = env.cycle + 2
    for index, piece in enumerate(stream):
        piece.completions[0].ro = True
        env.inject.append((start + index, piece.completions[0]))
    watch = BarrierWatch()
    answers = WriteWatch()
    device = PromptDevice(writes)
    await run_until_answered(env, stream + writes, None, [watch, answers, device], limit=2000)
    watch.check_direct(stream + writes)
    for write in writes:
        assert write.fail is None and write.answered
        due = watch.passed[write.tag] + 1
        assert answers.offered.get(write.tag) == due, \
            f"write tag {write.tag} answer offered in cycle {answers.offered.get(write.tag)}, " \
            f"due in cycle {due}"
    passed = sorted(watch.passed[p.tag] for p in stream)
    between = [watch.passed[w.tag] for w in writes
               if watch.passed[w.tag] - 1 in passed and watch.passed[w.tag] + 1 in passed]
    dut._log.info("writes committed between two read commits: %d of %d", len(between),
                  len(writes))
    assert between, "no write committed between two read commits"
    entries = [(p.final_eop_cycle + COMMIT_AFTER_FINAL, PASS_LANE, p) for p in stream]
    check_first_beats(env, entries)


@cocotb.test()
async def cfg_write_behind_held_read(dut):
    """A configuration write on the AXI ID of a read held at its barrier is itself held at a
    later posted write. Held tags leave the barrier in the order they completed, so the write
    is released behind the read, in the same cycle as its barrier passes or in the cycle after
    the read, and is answered in the cycle after its release. A write held ahead of a read
    leaves ahead of it in the same way."""
    env = Env(dut, SEED + 34, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    answers = WriteWatch()
    for write_first in (False, True, False, True):
        if write_first:
            write = await issued_write(env, 1)
            env.posted = (env.posted + 1) & 0xFFFF
            answer(env, write)
            await env.run(100, until=lambda e: write.done)
            read = await held_read(env, 1)
        else:
            read = await held_read(env, 1)
            write = await issued_write(env, 1)
            env.posted = (env.posted + 1) & 0xFFFF
            answer(env, write)
            await env.run(100, until=lambda e: write.done)
        await env.run(20)
        assert not read.answered and not write.answered, "a tag passed its barrier"

        # Only the first tag's posted writes turn visible, then all of them
        first, second = (write, read) if write_first else (read, write)
        watch = BarrierWatch()
        env.visible = first.stamp
        settle = [20]

        def sample(env_, first=first, watch=watch, settle=settle):
            watch.sample(env_)
            answers.sample(env_)
            settle[0] -= first.answered
            return settle[0] == 0

        await env.run(100, until=sample)
        assert not second.answered, "the second tag passed its barrier"
        visible_at = env.cycle + 1
        await run_until_answered(env, [second], visible_at, [watch, answers])
        assert watch.released[first.tag] < visible_at <= watch.released[second.tag] <= \
            visible_at + 1, f"released {watch.released}, second barrier open in {visible_at}"
        assert answers.offered[write.tag] == watch.released[write.tag] + 1, \
            f"write released in {watch.released[write.tag]}, answered in " \
            f"{answers.offered[write.tag]}"


@cocotb.test()
async def cfg_write_held_at_containment(dut):
    """A configuration write held at its barrier, and one whose completion never comes, when
    the port is contained. The held write is released at once and answered SLVERR, and the
    flush fails the waiting one, which is answered SLVERR as well."""
    env = Env(dut, SEED + 35, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    shots = []
    env.flush_source = event_list_source(shots)
    held = await issued_write(env, 1)
    env.posted = (env.posted + 1) & 0xFFFF
    answer(env, held)
    await env.run(100, until=lambda e: held.done)
    read = await held_read(env, 2)
    await env.run(20)
    assert not held.answered and not read.answered, "a tag passed its barrier"

    answers = WriteWatch()
    contained_at = env.cycle + 1

    def contain(env_):
        if env_.cycle == contained_at:
            env_.contained = True

    await env.run(50, until=lambda e: (answers.sample(e), held.answered and read.answered)[1],
                  hook=contain)
    assert held.answered and read.answered, "containment did not release the held tags"
    assert answers.resp[held.tag] == m.SLVERR, f"held write answered {answers.resp[held.tag]}"
    dut._log.info("held write answered %d cycles after containment",
                  answers.offered[held.tag] - contained_at)

    lost = await issued_write(env, 3)
    shots.append((m.FLUSH, lost.tag))
    await env.run(200, until=lambda e: (answers.sample(e), lost.answered)[1])
    assert lost.fail == "flush" and answers.resp[lost.tag] == m.SLVERR, \
        f"lost write ended {lost.fail}, answered {answers.resp.get(lost.tag)}"
    await env.drain()


@cocotb.test()
async def posted_after_arrival(dut):
    """Posted writes received in the cycles after a completion's arrival do not hold its read,
    because the completion carries the posted number current at its arrival. A completion
    that arrives after them waits until they are visible."""
    env = Env(dut, SEED + 40, barrier="manual", latency=None)
    await env.start()
    env.posted = env.visible = 0x10
    pieces = [line_piece(env, 3 + index) for index in range(4)]
    late = line_piece(env, 9)
    for piece in pieces + [late]:
        env.add_piece(piece)
    await env.run(200, until=lambda e: all(p.issued for p in pieces + [late]))

    # Each completion is followed by 1 to 4 posted writes, one a cycle from the cycle after it
    for gap, piece in enumerate(pieces, start=1):
        answer(env, piece)

        def arrive(env_, piece=piece, gap=gap):
            final = piece.final_eop_cycle
            if final is not None and final < env_.cycle <= final + gap:
                env_.posted = (env_.posted + 1) & 0xFFFF

        await env.run(100, until=lambda e, piece=piece: piece.answered, hook=arrive)
        check_first_beats(env, [(piece.final_eop_cycle + COMMIT_AFTER_FINAL, PASS_LANE, piece)])
        assert env.visible != env.posted, "the posted writes became visible"
        await env.run(10)
        env.visible = env.posted

    env.posted = (env.posted + 1) & 0xFFFF
    answer(env, late)
    await env.run(100, until=lambda e: late.done)
    await env.run(20)
    assert not late.answered, "a completion passed posted writes received before it"
    env.visible = env.posted
    await run_until_answered(env, [late], limit=100)


def whole_completion(env, piece):
    """One completion for the whole piece, whatever RCB boundaries it crosses."""
    start, end = piece.addr, piece.addr + piece.byte_count
    first_dw = start & ~3
    length = (end + 3) // 4 - first_dw // 4
    return m.Completion(tag=piece.tag, length=length, byte_count=end - start,
                        lower_addr=start & 0x7F, dws=m.dws_of(env.memory, first_dw, length),
                        first_byte=start, end_byte=end, piece=piece, final_of_piece=True)


# Start offset in the cell, beats and AXI size of reads whose one completion spills its last
# row over on at least one data width
SPILL_SHAPES = ((0x30, 2, 4), (0x3C, 2, 4), (0x10, 2, 4), (0x18, 3, 3), (0x24, 11, 2),
                (0x04, 15, 2), (0x34, 5, 2))


@cocotb.test()
async def spill_beside_one_beat_read(dut):
    """A read's one completion whose last row spills over into a second cell row, behind a
    held read of its ID, and in the next cycle the completion of a one-beat read of another ID.
    The one-beat read must keep the budget, and every read must return its data."""
    env = Env(dut, SEED + 41, latency=None)
    await env.start()
    spilled = 0
    for round_index in range(3):
        for offset, beats, size in SPILL_SHAPES:
            base = env.rng.randrange(0, 1 << 20, 4096)
            held = line_piece(env, 1)
            spill = m.Piece(id=1, kind=m.MEM, addr=base + 0x400 + offset, size=size, beats=beats)
            spill.completions = [whole_completion(env, spill)]
            one_beat = m.Piece(id=2 + round_index, kind=m.MEM,
                               addr=env.rng.randrange(0, 1 << 20, 64),
                               size=env.data_bytes.bit_length() - 1, beats=1)
            for piece in (held, spill, one_beat):
                env.add_piece(piece)
            await env.run(200, until=lambda e: all(p.issued for p in (held, spill, one_beat)))
            start = env.cycle + 2
            env.inject.append((start, spill.completions[0]))
            env.inject.append((start, one_beat.completions[0]))

            def count(env_):
                nonlocal spilled
                spilled += env_.get("u_reasm.u_rmw.pair_take_o") + env_.get("u_reasm.u_rmw.spill_row_o")
                return one_beat.answered

            await env.run(200, until=count)
            check_first_beats(env, [(one_beat.final_eop_cycle + COMMIT_AFTER_FINAL, PASS_LANE,
                                     one_beat)])
            gap = one_beat.final_eop_cycle - spill.final_eop_cycle
            assert gap == 1, (f"the one-beat read's beat came {gap} cycles after the spill of "
                              f"{beats} beats of {1 << size} bytes at offset {offset:#x}")
            answer(env, held)
            await run_until_answered(env, [held, spill, one_beat], limit=200)
    dut._log.info("%d spilled rows written beside their beat", spilled)
    assert spilled >= len(SPILL_SHAPES), "too few completions spilled"


@cocotb.test()
async def spill_with_buffer_nearly_full(dut):
    """With every cell reserved and all but the last read's cells written, fewer than three
    banks hold two free cells, so the allocator withdraws its promise of a second cell. A
    completion whose last row spills is then written over two slots with the input held for
    one cycle, and every read still returns its data."""
    env = Env(dut, SEED + 42, latency=None, ready_prob=0.0)
    await env.start()
    spill = m.Piece(id=1, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 4096) + 0x30, size=4,
                    beats=2)
    spill.completions = [whole_completion(env, spill)]
    # Reads of five cells each leave fewer than nine cells free, even with the few that the
    # R output buffer drains, so no three banks hold three
    size = env.data_bytes.bit_length() - 1
    fillers = [m.Piece(id=2 + index % 12, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64),
                       size=size, beats=320 >> size)
               for index in range((env.cells - spill.cells) // 5)]
    assert len(fillers) < env.tags, "too few tags for the fillers"
    await issue_and_answer_fillers(env, fillers + [spill], fillers)

    # Cells that R drained into its output stages are filled again, until no three banks
    # hold two free cells
    for _ in range(32):
        await env.run(20)
        if not env.get("u_reasm.u_alloc.pair_ready_o"):
            break
        await add_line(env, 14, fillers)
    free = env.get("free_cells_o")
    assert not env.get("u_reasm.u_alloc.pair_ready_o"), \
        f"a second cell is still promised with {free} cells free"

    late = 0

    def count(env_):
        nonlocal late
        late += env_.get("u_reasm.u_rmw.extra_pending_q")

    answer(env, spill)
    await env.run(200, until=lambda e: spill.done, hook=count)
    await env.run(8, hook=count)
    assert late == 1, f"the spilled row took {late} slots of its own"
    env.ready_prob = 1.0
    await run_until_answered(env, fillers + [spill], limit=4000)


def bank_free_cells(env):
    """Free cells of each of the four banks of the cell allocator."""
    width = (env.cells // 4).bit_length()
    word = env.get("u_reasm.u_alloc.bank_free_q")
    return [(word >> (bank * width)) & ((1 << width) - 1) for bank in range(4)]


@cocotb.test()
async def spill_beside_read_with_buffer_nearly_full(dut):
    """Reads of ID 1 held behind an unanswered read of that ID fill the buffer until at most
    eight cells are free, so that fewer than three banks hold three. A read of ID 1 whose one completion
    spills its last row into a second cell is answered, and in the next cycle the completion
    of a one-beat read of ID 2. The one-beat read heads its ID and finds R free, so it must
    keep the budget, and every read must return its data."""
    env = Env(dut, SEED + 45, latency=None)
    await env.start()
    size = env.data_bytes.bit_length() - 1
    held = line_piece(env, 1)
    spill = m.Piece(id=1, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 4096) + 0x30, size=4,
                    beats=2)
    spill.completions = [whole_completion(env, spill)]
    one_beat = m.Piece(id=2, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64), size=size,
                       beats=1)
    free_target = 8
    fillers = [m.Piece(id=1, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64), size=size,
                       beats=320 >> size)
               for _ in range((env.cells - free_target) // 5)]
    assert len(fillers) + 3 < env.tags, "too few tags for the fillers"
    pieces = [held, spill, one_beat] + fillers
    await issue_and_answer_fillers(env, pieces, fillers)

    # Lines of ID 1 take the last cells down to the target
    while env.get("free_cells_o") > free_target:
        await add_line(env, 1, fillers)
    await env.run(4)
    banks = bank_free_cells(env)
    dut._log.info("free cells by bank %s", banks)
    assert sum(banks) <= free_target, f"{sum(banks)} cells free, more than {free_target}"
    assert sum(count >= 3 for count in banks) < 3, f"three banks hold three free cells: {banks}"

    start = env.cycle + 2
    env.inject.append((start, spill.completions[0]))
    env.inject.append((start, one_beat.completions[0]))
    spilled = 0

    def count(env_):
        nonlocal spilled
        spilled += env_.get("u_reasm.u_rmw.pair_take_o") + env_.get("u_reasm.u_rmw.spill_row_o") + \
            env_.get("u_reasm.u_rmw.extra_pending_q")
        return one_beat.answered

    await env.run(200, until=count)
    # Behind a spill that the allocator may not pair, the parser leaves one cycle empty, and the
    # beat taken after it starts its budget there
    waited = one_beat.final_eop_cycle - one_beat.final_offer_cycle
    assert waited == 0, f"the one-beat read's beat waited {waited} cycles at the input"
    gap = one_beat.final_offer_cycle - spill.final_eop_cycle
    assert gap <= 2, f"the one-beat read's beat was offered {gap} cycles after the spill"
    assert spilled == 1, f"the spill took {spilled} row writes of its own"
    check_first_beats(env, [(one_beat.final_eop_cycle + COMMIT_AFTER_FINAL, PASS_LANE,
                             one_beat)])
    answer(env, held)
    await run_until_answered(env, [held, spill, one_beat] + fillers, limit=8000)


# Expiry offers from one cycle before to one cycle after the one-beat completion's offer
EXPIRY_OFFSETS = (-1, 0, 1)


@cocotb.test()
async def expiry_beside_one_beat_read(dut):
    """An expiry of a waiting tag is offered near the cycle in which the only completion of a
    one-beat read reaches our input. The expired read waits behind a held read of its ID, so
    its error answer does not take R. The one-beat read heads its ID and finds R free, so its
    first R beat must come within 7 cycles of its beat's offer, the block's 8 less the parser's
    output register, whatever cycle the expiry takes."""
    env = Env(dut, SEED + 43, latency=None)
    await env.start()
    size = env.data_bytes.bit_length() - 1
    shots = []
    late = []
    for round_index in range(2):
        for offset in EXPIRY_OFFSETS:
            held = line_piece(env, 1)
            expired = line_piece(env, 1)
            expired.lost = True
            one_beat = m.Piece(id=2 + round_index, kind=m.MEM,
                               addr=env.rng.randrange(0, 1 << 20, 64), size=size, beats=1)
            for piece in (held, expired, one_beat):
                env.add_piece(piece)
            await env.run(200, until=lambda e: all(p.issued for p in (held, expired, one_beat)))
            await env.run(4)
            start = env.cycle + 2
            env.inject.append((start, one_beat.completions[0]))
            shots.append((start + offset, expired.tag))

            def expiry(env_):
                if shots and shots[0][0] <= env_.cycle:
                    return (m.EXPIRE, shots.pop(0)[1])
                return None

            env.expire_source = expiry
            seen = {}

            def watch(env_):
                if env_.get("cpl_valid_i") and "offer" not in seen:
                    seen["offer"] = env_.cycle
                if env_.get("u_reasm.u_rmw.take_event") and "event" not in seen:
                    seen["event"] = env_.cycle
                return one_beat.answered and expired.done

            await env.run(200, until=watch)
            env.expire_source = None
            assert seen.get("offer") == start, \
                f"the one-beat completion was offered in cycle {seen.get('offer')}, not {start}"
            assert expired.fail == "timeout", f"the expired read ended with {expired.fail}"
            first = one_beat.final_eop_cycle + dict(
                (id(p), lat) for p, lat in env.latencies)[id(one_beat)]
            latency = first - start
            dut._log.info("expiry offered %+d, taken %+d, completion taken %+d, first R beat "
                          "%d cycles after the offer", offset, seen["event"] - start,
                          one_beat.final_eop_cycle - start, latency)
            if latency > 7:
                late.append((offset, latency))
            answer(env, held)
            await run_until_answered(env, [held, expired, one_beat], limit=200)
    assert not late, ("first R beat of the one-beat read later than 7 cycles after its offer "
                      f"(expiry offset, latency): {late}")


@cocotb.test()
async def spills_with_buffer_near_full(dut):
    """Reads of up to 512 bytes, each answered by one completion whose last row often spills,
    with R ready in one cycle of five and in nine of ten by turns, so that the buffer fills
    and drains and the allocator's promise of a second cell comes and goes. Spills must be
    written beside their beat while the promise holds and over two slots when it does not, and
    every read must return its data, with every cell free again at the end."""
    env = Env(dut, SEED + 44, latency=(2, 24), ready_prob=0.2)
    await env.start()
    for _ in range(800):
        piece = m.make_mem_piece(env.rng, env.rng.randrange(12), env.data_bytes, 4, 512)
        piece.last = env.rng.random() < 0.7
        piece.completions = [whole_completion(env, piece)]
        env.add_piece(piece)
    counts = {"beside": 0, "late": 0, "unpromised": 0, "yield": 0}

    def count(env_):
        env_.ready_prob = 0.2 if env_.cycle // 1500 % 2 == 0 else 0.9
        counts["beside"] += env_.get("u_reasm.u_rmw.pair_take_o") + \
            env_.get("u_reasm.u_rmw.spill_row_o")
        counts["late"] += env_.get("u_reasm.u_rmw.extra_pending_q")
        counts["unpromised"] += 1 - env_.get("u_reasm.u_alloc.pair_ready_o")
        counts["yield"] += env_.get("u_reasm.u_alloc.read_yield_o")

    await env.run(400000, until=lambda e: e.outstanding == 0 and not e.issue_queue, hook=count)
    env.ready_prob = 1.0
    await env.drain()
    dut._log.info("spills beside their beat %d, over two slots %d, cycles without a promise %d, "
                  "read yields %d", counts["beside"], counts["late"], counts["unpromised"],
                  counts["yield"])
    assert counts["beside"] > 20, "too few spills written beside their beat"
    assert counts["late"] > 5, "the promise was never missing when a spill came"


def offered_first_beats(env, pieces):
    """Fail on any read whose first R beat comes more than 7 cycles after the cycle its final
    beat was first offered, or later than the reads ahead of it on R allow. The offer is the
    parser's output register, so a beat that waits at our input counts against it."""
    entries = [(p.final_offer_cycle + COMMIT_AFTER_FINAL, PASS_LANE, p) for p in pieces]
    latest = latest_first_beats(entries)
    seen = first_beats(env)
    late = []
    for _, _, piece in entries:
        assert id(piece) in seen, f"tag {piece.tag} has no first R beat"
        if seen[id(piece)] > latest[id(piece)]:
            late.append((piece.tag, seen[id(piece)] - piece.final_offer_cycle))
    return late


def one_beat_stream(env, count):
    """One-beat reads of IDs 2 and up, one per ID, at random lines."""
    size = env.data_bytes.bit_length() - 1
    return [m.Piece(id=2 + index, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64),
                    size=size, beats=1)
            for index in range(count)]


# Events of one round, offered from this cycle of the completion burst on
EVENT_STARTS = (0, 1, 2, 3, 5)


@cocotb.test()
async def events_among_completion_stream(dut):
    """One-beat reads of twelve IDs complete in every cycle while three expiries and two
    flushes of reads held behind an open read of ID 1 are offered at once, so the events follow
    each other in the middle of the stream. Each event must take a cycle that the parser left
    empty, so no completion beat waits at our input, and every one-beat read heads its ID, so
    its first R beat must come within 7 cycles of its beat's offer once R is free."""
    env = Env(dut, SEED + 46, latency=None, quarantine_cycles=50)
    await env.start()
    late = []
    taken_in_stream = 0
    for round_index, event_start in enumerate(EVENT_STARTS * 2):
        held = line_piece(env, 1)
        lost = [line_piece(env, 1) for _ in range(5)]
        for piece in lost:
            piece.lost = True
        stream = one_beat_stream(env, 12)
        pieces = [held] + lost + stream
        for piece in pieces:
            env.add_piece(piece)
        await env.run(400, until=lambda e: all(p.issued for p in pieces))
        await env.run(4)
        start = env.cycle + 2
        for piece in stream:
            env.inject.append((start, piece.completions[0]))
        expiries = [(m.EXPIRE, piece.tag) for piece in lost[:3]]
        flushes = [(m.FLUSH, piece.tag) for piece in lost[3:]]

        def source(events):
            return lambda env_: events.pop() if events and \
                env_.cycle >= start + event_start else None

        env.expire_source = source(expiries)
        env.flush_source = source(flushes)
        takes = []

        def watch(env_):
            if env_.get("u_reasm.u_rmw.take_event"):
                takes.append(env_.cycle)
            return all(p.answered for p in stream) and all(p.done for p in lost)

        await env.run(400, until=watch)
        env.expire_source = None
        env.flush_source = None
        first, last = min(p.final_eop_cycle for p in stream), max(
            p.final_eop_cycle for p in stream)
        taken_in_stream += sum(first < cycle < last for cycle in takes)
        assert [p.fail for p in lost] == ["timeout"] * 3 + ["flush"] * 2, \
            f"round {round_index}: the held reads ended with {[p.fail for p in lost]}"
        late += offered_first_beats(env, stream)
        answer(env, held)
        await run_until_answered(env, pieces, limit=400)
    dut._log.info("events taken inside the completion stream %d, gaps made %d, beats refused %d",
                  taken_in_stream, env.gaps_made, env.refused)
    assert env.refused == 0, f"{env.refused} completion beats waited at our input"
    assert taken_in_stream >= len(EVENT_STARTS) * 2, "too few events met the stream"
    assert not late, f"first R beats late after the offer (tag, cycles): {late}"


@cocotb.test()
async def event_forced_without_gaps(dut):
    """The bench leaves out the parser's gaps, and one-beat reads of thirteen IDs complete in
    every cycle while an expiry of a read held behind an open read of ID 1 is offered at the
    start of the stream. With no empty input cycle the expiry must still take the slot, ahead
    of a completion beat, once eight completions have started ahead of it, and every read must
    be answered with its data."""
    env = Env(dut, SEED + 48, latency=None, quarantine_cycles=50, gaps=False)
    await env.start()
    held = line_piece(env, 1)
    lost = line_piece(env, 1)
    lost.lost = True
    stream = one_beat_stream(env, 13)
    pieces = [held, lost] + stream
    for piece in pieces:
        env.add_piece(piece)
    await env.run(400, until=lambda e: all(p.issued for p in pieces))
    await env.run(4)
    start = env.cycle + 2
    for piece in stream:
        env.inject.append((start, piece.completions[0]))
    events = [(m.EXPIRE, lost.tag)]
    env.expire_source = lambda env_: events.pop() if events and env_.cycle >= start else None
    takes = []
    forced = []

    def watch(env_):
        if env_.get("u_reasm.u_rmw.take_event"):
            takes.append(env_.cycle)
            if env_.get("u_reasm.u_rmw.cpl_valid_i"):
                forced.append(env_.cycle)
        return all(p.answered for p in stream) and lost.done

    await env.run(400, until=watch)
    env.expire_source = None
    dut._log.info("expiry offered in cycle %d, taken in %s, ahead of a beat in %s, beats "
                  "refused %d", start, takes, forced, env.refused)
    assert lost.fail == "timeout", f"the held read ended with {lost.fail}"
    assert takes and forced == takes, \
        f"the expiry took cycles {takes}, ahead of a completion beat in {forced}"
    # Accepted a cycle after its offer, then eight completions go first
    assert takes[0] <= start + 1 + 8 + 2, \
        f"the expiry waited from cycle {start} to {takes[0]} beside the stream"
    answer(env, held)
    await run_until_answered(env, pieces, limit=400)


@cocotb.test()
async def spill_without_pair_beside_one_beat_read(dut):
    """Reads of ID 1 held behind an unanswered read of that ID fill the buffer until fewer than
    three banks hold two free cells, so the allocator cannot pair a spilled row. A read of ID 1
    whose one completion spills its last row is answered, and right behind it the completion of
    a one-beat read of ID 2, which heads its ID and finds R free. The spilled row takes a slot
    of its own, which the parser leaves empty, so the one-beat read's beat never waits at our
    input and its first R beat comes within 7 cycles of its offer."""
    env = Env(dut, SEED + 47, latency=None)
    await env.start()
    size = env.data_bytes.bit_length() - 1
    held = line_piece(env, 1)
    spill = m.Piece(id=1, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 4096) + 0x30, size=4,
                    beats=2)
    spill.completions = [whole_completion(env, spill)]
    one_beat = m.Piece(id=2, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64), size=size,
                       beats=1)
    fillers = [m.Piece(id=1, kind=m.MEM, addr=env.rng.randrange(0, 1 << 20, 64), size=size,
                       beats=320 >> size)
               for _ in range((env.cells - 8) // 5)]
    assert len(fillers) + 7 <= env.tags, "too few tags for the fillers"
    pieces = [held, spill, one_beat] + fillers
    await issue_and_answer_fillers(env, pieces, fillers)

    # Lines of ID 1 take cells until no three banks hold two
    for _ in range(32):
        await env.run(4)
        if not env.get("u_reasm.u_alloc.pair_ready_o"):
            break
        await add_line(env, 1, fillers)
    banks = bank_free_cells(env)
    dut._log.info("free cells by bank %s", banks)
    assert sum(count >= 2 for count in banks) < 3, f"three banks hold two free cells: {banks}"

    start = env.cycle + 2
    env.inject.append((start, spill.completions[0]))
    env.inject.append((start, one_beat.completions[0]))
    slots = 0

    def count(env_):
        nonlocal slots
        slots += env_.get("u_reasm.u_rmw.extra_pending_q")
        return one_beat.answered

    await env.run(200, until=count)
    assert slots == 1, f"the spilled row took {slots} slots of its own"
    assert one_beat.final_offer_cycle - spill.final_eop_cycle <= 2, \
        "the one-beat read's beat was not offered right behind the spill and its gap"
    late = offered_first_beats(env, [one_beat])
    assert env.refused == 0, f"{env.refused} completion beats waited at our input"
    assert not late, f"first R beat of the one-beat read late after its offer: {late}"
    answer(env, held)
    await run_until_answered(env, pieces + fillers, limit=8000)
