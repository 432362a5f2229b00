"""Unit tests of the tag tracker and admission control."""

from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from tracker_model import (
    COMPLETE,
    EVENT_CRS_RETRY,
    EVENT_EXPIRE,
    FREE_LIST_LATENCY,
    HAND_SLACK,
    FAILED,
    FREE,
    QUARANTINED,
    STREAMING,
    WAITING,
    AdmissionModel,
    ModelError,
    TagSet,
    TrackerModel,
    make_rng,
)

PERIOD_NS = 10
PIECE_CELLS_MAX = 65


class Bench:
    """Drives the tracker as the request engine and reassembly engine would, and checks it.

    Every owner acts in every cycle it can: the request engine issues whenever a tag is offered,
    the read-modify-write stage answers a waiting tag (or fails an expired one first), the
    sequencer picks a complete or failed tag and retires a streaming one. Silent tags never get
    a completion, so only the timer can end them.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = make_rng(seed)
        self.tags = len(dut.tag_state_o) // 3
        self.tag_bits = len(dut.free_tag_o)
        self.issue_bits = len(dut.issue_i)
        self.model = TrackerModel(self.tags)
        self.admission = AdmissionModel(1 << (len(dut.release_cells_i) - 1))
        self.cycle = 0
        self.last_issue = None

        # Stimulus knobs
        self.issue_rate = 1.0
        self.answer_rate = 1.0
        self.pick_rate = 1.0
        self.retire_rate = 1.0
        self.silent_rate = 0.0
        self.ur_rate = 0.1
        self.check_fail_rate = 0.1
        self.ready_rate = 0.7
        self.admission_active = False
        self.take_rate = 0.8
        self.release_rate = 0.3
        self.issue_hold = False
        self.contained = 0
        self.link_lost = 0
        self.flush_rate = 0.0

        self.stats = {
            "issue": 0, "rmw": 0, "pick": 0, "retire": 0, "answer": 0, "hand": 0, "expire": 0,
            "all_owners": 0, "two_returns": 0, "take": 0, "grant_refused": 0,
        }
        self._reset_standin()

    def _reset_standin(self):
        self.answerable = TagSet()
        self.ending = [None] * self.tags
        self.pending_fail = deque()
        self.read_tag = None
        self.expire_last_valid = False
        self.expire_accepted = False
        self.expire_ready = 0

    # Setup
    def configure(self, tag_limit=0, ten_bit=0, timeout=2, prescaler=0):
        dut = self.dut
        dut.tag_limit_i.value = tag_limit
        dut.ten_bit_tags_i.value = ten_bit
        dut.timeout_ticks_i.value = timeout
        dut.tick_prescaler_i.value = prescaler
        self.model.configure(tag_limit, ten_bit, timeout, prescaler)

    def idle_inputs(self):
        # Immediate, so that random initial inputs never reach a clock edge
        dut = self.dut
        for name in ("issue_valid_i", "rmw_valid_i", "pick_valid_i", "retire_valid_i",
                     "expire_ready_i", "reserve_valid_i", "reserve_take_i", "issue_i",
                     "entry_read_tag_i", "rmw_tag_i", "rmw_state_i", "pick_tag_i",
                     "pick_state_i", "retire_tag_i", "retire_state_i", "reserve_cells_i",
                     "release_cells_i", "crs_retry_delay_i", "crs_wait_valid_i",
                     "crs_wait_tag_i", "answer_valid_i", "answer_tag_i", "answer_state_i",
                     "contained_i", "link_lost_i"):
            getattr(dut, name).value = Immediate(0)

    async def start(self, **settings):
        dut = self.dut
        dut.rst_ni.value = Immediate(0)
        dut.clk_i.value = Immediate(0)
        self.idle_inputs()
        self.configure(**settings)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model.reset(self.cycle)
        self.admission.reset()

    async def reset_now(self, cycles=3):
        """Reset at a falling edge in mid-traffic; the caller's next cycle is the first after it."""
        dut = self.dut
        dut.rst_ni.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            self.cycle += 1
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.model.reset(self.cycle)
        self.admission.reset()
        self._reset_standin()

    # One clock cycle: drive at the falling edge, update the model at the rising edge, check
    def _choose(self):
        dut = self.dut
        model = self.model
        rng = self.rng
        choice = {"issue": None, "rmw": None, "pick": None, "retire": None, "answer": None}

        # free_valid_o follows contained_i, so no issue in the cycle that changes it
        settled = self.contained == int(dut.contained_i.value)
        if not self.issue_hold and settled and int(dut.free_valid_o.value) and \
                rng.random() < self.issue_rate:
            tag = int(dut.free_tag_o.value)
            rest = self.issue_bits - self.tag_bits
            entry = (tag << rest) | rng.getrandbits(rest)
            choice["issue"] = (tag, entry)

        while self.pending_fail and model.state[self.pending_fail[0]] != WAITING:
            self.pending_fail.popleft()
        if self.pending_fail:
            tag = self.pending_fail.popleft()
            choice["rmw"] = (tag, FAILED)
            self.ending[tag] = "timeout"
        elif len(self.answerable) and rng.random() < self.answer_rate:
            tag = self.answerable.pick(rng)
            roll = rng.random()
            if roll < self.ur_rate:
                choice["rmw"] = (tag, FAILED)
                self.ending[tag] = "ur"
            elif roll < self.ur_rate + self.check_fail_rate:
                choice["rmw"] = (tag, FAILED)
                self.ending[tag] = "check"
            elif roll < self.ur_rate + self.check_fail_rate + self.flush_rate:
                choice["rmw"] = (tag, FAILED)
                self.ending[tag] = "flush"
            else:
                choice["rmw"] = (tag, COMPLETE)
                self.ending[tag] = "ok"
        if choice["rmw"] is not None and choice["rmw"][0] in self.answerable:
            self.answerable.remove(choice["rmw"][0])

        complete = model.by_state[COMPLETE]
        failed = model.by_state[FAILED]
        ready_count = len(complete) + len(failed)
        if ready_count and rng.random() < self.pick_rate:
            if rng.randrange(ready_count) < len(complete):
                tag = complete.pick(rng)
            else:
                tag = failed.pick(rng)
            choice["pick"] = (tag, STREAMING)

        streaming = model.by_state[STREAMING]
        if len(streaming) and rng.random() < self.retire_rate:
            tag = streaming.pick(rng)
            quarantine = self.ending[tag] in ("timeout", "check", "flush")
            choice["retire"] = (tag, QUARANTINED if quarantine else FREE)
        return choice

    def _drive(self, choice):
        dut = self.dut
        dut.contained_i.value = self.contained
        dut.link_lost_i.value = self.link_lost
        self.model.contained = bool(self.contained)
        self.model.link_lost = bool(self.link_lost)
        issue = choice["issue"]
        dut.issue_valid_i.value = int(issue is not None)
        if issue is not None:
            dut.issue_i.value = issue[1]
        for owner in ("rmw", "pick", "retire", "answer"):
            write = choice[owner]
            getattr(dut, f"{owner}_valid_i").value = int(write is not None)
            if write is not None:
                getattr(dut, f"{owner}_tag_i").value = write[0]
                getattr(dut, f"{owner}_state_i").value = write[1]

        # Expiry handshake: ready may lag a new expiry by one cycle, never more
        valid = int(dut.expire_valid_o.value)
        if valid and self.expire_last_valid and not self.expire_accepted:
            self.expire_ready = 1
        else:
            self.expire_ready = int(self.rng.random() < self.ready_rate)
        dut.expire_ready_i.value = self.expire_ready

        # Issue table read of a live tag
        live = [state for state in (WAITING, COMPLETE, FAILED, STREAMING, QUARANTINED)
                if len(self.model.by_state[state])]
        if live:
            self.read_tag = self.model.by_state[self.rng.choice(live)].pick(self.rng)
            dut.entry_read_tag_i.value = self.read_tag
            # A lent tag is quarantined, so its issue table write can meet this read
            if issue is not None and issue[0] == self.read_tag:
                self.read_tag = None
        else:
            self.read_tag = None

    async def _drive_admission(self):
        dut = self.dut
        rng = self.rng
        model = self.admission
        valid = int(rng.random() < 0.8)
        cells = rng.randint(1, PIECE_CELLS_MAX)
        dut.reserve_valid_i.value = valid
        dut.reserve_cells_i.value = cells
        held = model.outstanding()
        release = 0
        if held and rng.random() < self.release_rate:
            release = rng.randint(1, min(held, PIECE_CELLS_MAX))
        dut.release_cells_i.value = release
        await Timer(1, unit="ns")
        grant = int(dut.reserve_grant_o.value)
        expected = model.grant(valid, cells)
        if grant != expected:
            raise ModelError(f"cycle {self.cycle}: grant {grant} for {cells} cells with "
                             f"{model.reserved} reserved, model {int(expected)}")
        if valid and not grant:
            self.stats["grant_refused"] += 1
        take = int(grant and rng.random() < self.take_rate)
        dut.reserve_take_i.value = take
        self.stats["take"] += take
        return (cells if take else 0), release

    async def cycle_once(self):
        dut = self.dut
        model = self.model
        choice = self._choose()
        self._drive(choice)
        admission = None
        if self.admission_active:
            admission = await self._drive_admission()
        expire_valid = int(dut.expire_valid_o.value)
        expire_tag = int(dut.expire_tag_o.value) if expire_valid else None
        read_tag = self.read_tag

        await RisingEdge(dut.clk_i)
        self.cycle += 1
        model.cycle = self.cycle
        model.apply(choice["issue"], choice["rmw"], choice["pick"], choice["retire"],
                    choice["answer"])
        issue = choice["issue"]
        self.last_issue = issue
        if issue is not None:
            tag = issue[0]
            if self.rng.random() >= self.silent_rate:
                self.answerable.add(tag)
        accepted = bool(expire_valid and self.expire_ready)
        if accepted and model.state[expire_tag] == WAITING:
            self.pending_fail.append(expire_tag)
        if admission is not None:
            self.admission.apply(*admission)

        await ReadOnly()
        released = model.check_states(dut.tag_state_o.value.to_unsigned())
        if len(released) > 1:
            raise ModelError(f"cycle {self.cycle}: hand freed {len(released)} tags at once")
        for owner in ("issue", "rmw", "pick", "retire", "answer"):
            if choice[owner] is not None:
                self.stats[owner] += 1
        self.stats["hand"] += len(released)
        if all(choice[owner] is not None for owner in ("issue", "rmw", "pick", "retire")) and released:
            self.stats["all_owners"] += 1
        if released and choice["retire"] is not None and choice["retire"][1] == FREE:
            self.stats["two_returns"] += 1

        model.check_outstanding(int(dut.outstanding_o.value))
        free_valid = int(dut.free_valid_o.value)
        model.check_free(free_valid, int(dut.free_tag_o.value) if free_valid else None)

        if int(dut.expire_valid_o.value):
            tag = int(dut.expire_tag_o.value)
            if int(dut.expire_kind_o.value) != EVENT_EXPIRE:
                raise ModelError(f"cycle {self.cycle}: expiry event of kind {int(dut.expire_kind_o.value)}")
            if expire_valid and not accepted:
                if tag != expire_tag:
                    raise ModelError(f"cycle {self.cycle}: expiry changed from {expire_tag} to {tag} "
                                     f"while waiting for ready")
            else:
                model.check_expiry(tag)
                self.stats["expire"] += 1
        elif expire_valid and not accepted:
            raise ModelError(f"cycle {self.cycle}: expiry for {expire_tag} withdrawn")
        self.expire_last_valid = bool(int(dut.expire_valid_o.value))
        self.expire_accepted = accepted

        if read_tag is not None:
            got = dut.entry_read_o.value.to_unsigned()
            if got != model.entry[read_tag]:
                raise ModelError(f"cycle {self.cycle}: issue table entry of tag {read_tag} is "
                                 f"{got:#x}, expected {model.entry[read_tag]:#x}")

        model.check_expiry_late()
        model.check_quarantine_late()

        if self.admission_active:
            reserved = int(dut.reserved_o.value)
            if reserved != self.admission.reserved:
                raise ModelError(f"cycle {self.cycle}: reserved {reserved}, model "
                                 f"{self.admission.reserved}")

        await FallingEdge(dut.clk_i)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle_once()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycle_once()
        raise ModelError(f"cycle {self.cycle}: {what} not reached in {limit} cycles")

    def report(self):
        self.dut._log.info("stats %s", self.stats)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def all_owners_every_cycle(dut):
    """Issue, read-modify-write, pick, retire and hand all write state in the same cycles."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    bench.silent_rate = 0.3
    # Two ticks of timeout, so that an expiry in the first tick after issue is caught as early
    await bench.start(timeout=2, ten_bit=1)
    await bench.run(8000)
    bench.report()
    assert bench.stats["all_owners"] >= 100, bench.stats
    assert bench.stats["two_returns"] >= 100, bench.stats
    assert bench.stats["expire"] >= 100, bench.stats


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def mass_expiry_under_full_rate(dut):
    """128 tags expire in one tick while completions keep the read-modify-write port busy."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    timeout = 2
    # A prescaler below twice the tag count must be clamped to it
    await bench.start(timeout=timeout, ten_bit=1, prescaler=bench.tags // 2)
    period = bench.model.period
    assert period == 2 * bench.tags

    # Silent tags first, issued back to back inside the first tick after reset
    bench.silent_rate = 1.0
    bench.pick_rate = 0.0
    silent = []
    for _ in range(256):
        if len(silent) == 128:
            break
        await bench.cycle_once()
        if bench.last_issue is not None:
            silent.append(bench.last_issue[0])
    assert len(silent) == 128 and bench.cycle < period // 2, bench.cycle

    # Then full-rate traffic on the other tags
    bench.silent_rate = 0.0
    bench.pick_rate = 1.0
    bench.ur_rate = 0.0
    bench.check_fail_rate = 0.0
    # Slowest legal reassembly engine: every expiry waits one cycle for ready
    bench.ready_rate = 0.0
    rmw_before = bench.stats["rmw"]
    start = bench.cycle
    await bench.run((2 * timeout + 2) * period)
    bench.report()

    expired = [tag for tag, _ in bench.model.expiries]
    assert sorted(set(silent) - set(expired)) == [], "silent tags never expired"
    windows = [elapsed for tag, elapsed in bench.model.expiries if tag in silent]
    dut._log.info("expiry after issue: %d..%d cycles, tick %d", min(windows), max(windows), period)
    released = [tag for tag, _ in bench.model.releases]
    assert set(silent) <= set(released), "quarantined tags never released"
    busy = (bench.stats["rmw"] - rmw_before) / (bench.cycle - start)
    assert busy > 0.95, f"read-modify-write busy {busy:.2f}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def quarantine_and_reuse(dut):
    """A timed-out tag is held for one more timeout; a UR-ended tag is offered again at once."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    timeout = 3
    await bench.start(timeout=timeout, ten_bit=1)
    period = bench.model.period
    model = bench.model

    # Take every tag and park the answered ones in COMPLETE
    bench.retire_rate = 0.0
    bench.pick_rate = 0.0
    bench.ur_rate = 0.0
    bench.check_fail_rate = 0.0
    await bench.run_until(lambda: model.outstanding == bench.tags, 2 * bench.tags, "all tags out")
    bench.issue_hold = True
    bench.answer_rate = 0.0
    await bench.run(8)
    assert int(dut.free_valid_o.value) == 0

    # UR ends a tag: offered again within a few cycles of its retire
    victim = model.by_state[COMPLETE].items[0]
    bench.ending[victim] = "ur"
    await _step_owner(bench, "pick", victim, STREAMING)
    await _step_owner(bench, "retire", victim, FREE)
    retired = bench.cycle
    await bench.run_until(lambda: int(dut.free_valid_o.value), 6, "UR-ended tag offered")
    assert int(dut.free_tag_o.value) == victim
    dut._log.info("UR-ended tag %d offered %d cycles after retire", victim, bench.cycle - retired)

    # Reissue it as a silent tag: it times out, streams, and sits in quarantine
    bench.silent_rate = 1.0
    bench.issue_hold = False
    await bench.cycle_once()
    bench.issue_hold = True
    assert model.state[victim] == WAITING
    issued = model.issued_at[victim]
    await bench.run_until(lambda: model.state[victim] == FAILED, (timeout + 2) * period, "expiry")
    await _step_owner(bench, "pick", victim, STREAMING)
    await _step_owner(bench, "retire", victim, QUARANTINED)
    quarantined = bench.cycle
    for _ in range((timeout + 3) * period):
        if model.state[victim] != QUARANTINED:
            break
        assert int(dut.free_valid_o.value) == 0, "tag offered while quarantined"
        await bench.cycle_once()
    assert model.state[victim] == FREE, "quarantine never ended"
    freed = bench.cycle
    dut._log.info("tag %d: issued %d, quarantined %d, freed %d, tick %d", victim, issued,
                  quarantined, freed, period)
    assert freed - issued > (2 * timeout - 1) * period
    await bench.run_until(lambda: int(dut.free_valid_o.value), 6, "released tag offered")
    assert int(dut.free_tag_o.value) == victim
    bench.report()


async def _step_owner(bench, owner, tag, state):
    """One cycle in which only the named owner writes."""
    saved = (bench.issue_rate, bench.answer_rate, bench.pick_rate, bench.retire_rate)
    bench.issue_rate = bench.answer_rate = bench.pick_rate = bench.retire_rate = 0.0
    original = bench._choose

    def forced():
        choice = original()
        choice[owner] = (tag, state)
        return choice

    bench._choose = forced
    await bench.cycle_once()
    bench._choose = original
    bench.issue_rate, bench.answer_rate, bench.pick_rate, bench.retire_rate = saved


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def limit_and_ten_bit_tags(dut):
    """Tag limit, 10-bit tags only when enabled, and refill from an empty free list."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    model = bench.model
    await bench.start(timeout=8, tag_limit=5)

    # Limit holds with traffic running
    bench.retire_rate = 0.3
    peak = 0
    for _ in range(300):
        await bench.cycle_once()
        peak = max(peak, model.outstanding)
    assert peak == 5, peak

    # Without 10-bit tags only 256 are handed out
    bench.configure(timeout=8, tag_limit=0, ten_bit=0)
    bench.retire_rate = 0.0
    bench.pick_rate = 0.0
    for _ in range(bench.tags + 50):
        await bench.cycle_once()
    short_limit = min(bench.tags, 256)
    assert model.outstanding == short_limit, model.outstanding
    assert all(tag < 256 for tag in range(bench.tags) if model.state[tag] != FREE)

    # With them, every tag
    bench.configure(timeout=8, tag_limit=0, ten_bit=1)
    await bench.run_until(lambda: model.outstanding == bench.tags, bench.tags, "all tags out")

    # Empty free list: retire everything at full rate, two returns a cycle where quarantined
    bench.issue_hold = True
    bench.pick_rate = 1.0
    bench.retire_rate = 1.0
    for _ in range(3 * bench.tags):
        await bench.cycle_once()
    bench.issue_hold = False
    for _ in range(4 * bench.tags):
        await bench.cycle_once()
    bench.report()
    reissued = model.outstanding
    assert reissued == bench.tags or bench.stats["issue"] > 2 * bench.tags, (reissued, bench.stats)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def limit_one_reuse(dut):
    """At a tag limit of one, every read takes a tag in the first cycle that the limit allows."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    model = bench.model
    await bench.start(timeout=8, tag_limit=1)
    bench.ur_rate = 0.0
    bench.check_fail_rate = 0.0

    # Past the fill counter, so the later tags come back through the FIFO banks
    short_tags = min(bench.tags, 256)
    issued = []
    for _ in range(6 * short_tags):
        await bench.cycle_once()
        offered = int(dut.free_valid_o.value)
        if offered != int(model.available()):
            raise ModelError(f"cycle {bench.cycle}: free_valid_o {offered}, but the limit "
                             f"{'allows' if model.available() else 'forbids'} a tag")
        if bench.last_issue is not None:
            issued.append(bench.cycle)

    gaps = sorted({later - earlier for earlier, later in zip(issued, issued[1:])})
    dut._log.info("%d reads at limit 1, cycles between issues %s", len(issued), gaps)
    assert len(issued) > short_tags, len(issued)
    assert len(gaps) == 1, gaps
    bench.report()


async def _issue_offered(bench, write):
    """One cycle in which the request engine takes the offered tag, for a read or a
    configuration write, and no other owner writes."""
    write_bit = bench.issue_bits - bench.tag_bits - 12
    original = bench._choose

    def forced():
        choice = original()
        if choice["issue"] is not None:
            tag, entry = choice["issue"]
            entry = entry & ~(1 << write_bit) | int(write) << write_bit
            choice["issue"] = (tag, entry)
        return choice

    saved = (bench.answer_rate, bench.pick_rate, bench.retire_rate)
    bench.answer_rate = bench.pick_rate = bench.retire_rate = 0.0
    bench.issue_hold = False
    bench._choose = forced
    await bench.cycle_once()
    bench._choose = original
    bench.issue_hold = True
    bench.answer_rate, bench.pick_rate, bench.retire_rate = saved
    return bench.last_issue


async def _expect_none_offered(bench, cycles):
    for _ in range(cycles):
        await bench.cycle_once()
        assert not bench.model.available(), f"cycle {bench.cycle}: the model has a free tag"
        assert not int(bench.dut.free_valid_o.value), \
            f"cycle {bench.cycle}: tag {int(bench.dut.free_tag_o.value)} offered, none free"


async def _reissue_returned(bench, tag, how, write=False):
    """The returned tag is the only free tag below 256. Wait for its offer, issue it and check
    that the short list is empty again."""
    dut = bench.dut
    model = bench.model
    short_tags = min(bench.tags, 256)
    listed = sorted(free for free in model.by_state[FREE].items if free < 256)
    assert listed == [tag], f"free tags below 256 {listed}, expected only {tag}"
    returned = bench.cycle
    counts = [model.outstanding]
    while not int(dut.free_valid_o.value):
        assert bench.cycle - returned <= FREE_LIST_LATENCY, f"tag {tag} never offered"
        await bench.cycle_once()
        counts.append(model.outstanding)
    offered = int(dut.free_tag_o.value)
    assert offered == tag, f"tag {offered} offered, the model has only tag {tag} free"
    assert model.outstanding == short_tags - 1, counts
    dut._log.info("%s: tag %d offered %d cycles after its state turned FREE, outstanding %s",
                  how, tag, bench.cycle - returned, counts)

    issued = await _issue_offered(bench, write)
    assert issued is not None and issued[0] == tag, f"issued {issued}, offered {tag}"
    assert model.state[tag] == WAITING and model.outstanding == short_tags
    await bench.run_until(lambda: model.state[tag] == COMPLETE, 8, f"answer of tag {tag}")
    await _expect_none_offered(bench, 8)
    return counts


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def empty_short_list_refill(dut):
    """With 10-bit tags off, the tag limit at the build's tag count and every tag below 256
    out, one tag comes back to the empty short list by each return path in turn: the
    sequencer's retire, the answer of a configuration write and the hand at the end of a
    quarantine. Each time the tracker must offer that tag again, it must be issued, and no tag
    from 256 up may stand in for it. On builds above 256 tags the limit never hides the wait."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    model = bench.model
    timeout = 2
    await bench.start(timeout=timeout, tag_limit=0, ten_bit=0)
    period = model.period
    short_tags = min(bench.tags, 256)

    # Every short tag out, answered and parked in COMPLETE
    bench.pick_rate = 0.0
    bench.retire_rate = 0.0
    bench.ur_rate = 0.0
    bench.check_fail_rate = 0.0
    await bench.run_until(lambda: model.outstanding == short_tags, 4 * short_tags,
                          "all short tags out")
    bench.issue_hold = True
    await bench.run_until(lambda: len(model.by_state[COMPLETE]) == short_tags, 64,
                          "all short tags answered")
    assert model.outstanding == short_tags and model.limit() == bench.tags
    await _expect_none_offered(bench, 8)

    # Sequencer: pick, then retire to FREE. The tag is reissued as a configuration write.
    victim = model.by_state[COMPLETE].pick(bench.rng)
    await _step_owner(bench, "pick", victim, STREAMING)
    await _step_owner(bench, "retire", victim, FREE)
    counts = await _reissue_returned(bench, victim, "retire", write=True)
    assert counts[0] == short_tags, f"retired tag left the outstanding count early: {counts}"

    # Configuration write answer, straight from COMPLETE to FREE
    await _step_owner(bench, "answer", victim, FREE)
    counts = await _reissue_returned(bench, victim, "answer")
    assert counts[0] == short_tags - 1, counts

    # Timer hand at the end of a quarantine
    victim = model.by_state[COMPLETE].pick(bench.rng)
    await _step_owner(bench, "pick", victim, STREAMING)
    await _step_owner(bench, "retire", victim, QUARANTINED)
    for _ in range((2 * timeout + 2) * period):
        await bench.cycle_once()
        if model.state[victim] != QUARANTINED:
            break
        assert not int(dut.free_valid_o.value), f"tag offered while tag {victim} is quarantined"
    assert model.state[victim] == FREE, f"quarantine of tag {victim} never ended"
    counts = await _reissue_returned(bench, victim, "hand")
    assert counts[0] == short_tags - 1, counts

    bench.report()
    assert bench.stats["answer"] == 1 and bench.stats["hand"] == 1, bench.stats
    assert model.outstanding == short_tags


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then a request in the first cycle after reset."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    bench.silent_rate = 0.2
    bench.admission_active = True
    bench.take_rate = 1.0
    await bench.start(timeout=2, ten_bit=1)
    await bench.run(1500)
    assert bench.model.outstanding > 0 and bench.admission.reserved > 0
    await bench.reset_now()
    assert int(dut.free_valid_o.value) == 1, "no tag in the first cycle after reset"
    assert int(dut.reserved_o.value) == 0, "reservations survived reset"
    issued_before = bench.stats["issue"]
    taken_before = bench.stats["take"]
    await bench.cycle_once()
    assert bench.stats["issue"] == issued_before + 1, "first-cycle request not issued"
    await bench.run(1500)
    assert bench.stats["take"] > taken_before
    bench.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def admission_random(dut):
    """Random reserve, take and release against the cell count."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    await bench.start(timeout=8)
    bench.issue_rate = 0.0
    bench.admission_active = True
    # Filling, draining, then running at the edge of full
    for take_rate, release_rate in ((1.0, 0.1), (0.2, 0.6), (1.0, 0.5)):
        bench.take_rate = take_rate
        bench.release_rate = release_rate
        await bench.run(1500)
    bench.report()
    assert bench.stats["grant_refused"] > 50, bench.stats
    assert bench.admission.reserved <= bench.admission.cells



async def _direct_start(dut, timeout, delay=0, prescaler=0):
    """Reset with every input idle, by default with the prescaler at its floor, for directed
    tests that drive the tracker's ports themselves."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    await bench.start(timeout=timeout, prescaler=prescaler)
    dut.crs_retry_delay_i.value = delay
    return bench


async def _issue_silent(dut, bench, count):
    """Issue count tags back to back, driving at falling edges, and return them."""
    tags = []
    while len(tags) < count:
        await FallingEdge(dut.clk_i)
        valid = int(dut.free_valid_o.value)
        dut.issue_valid_i.value = valid
        if valid:
            tag = int(dut.free_tag_o.value)
            dut.issue_i.value = tag << (bench.issue_bits - bench.tag_bits)
            tags.append(tag)
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.issue_valid_i.value = 0
    return tags


async def _owner_write(dut, owner, tag, state, crs_wait=False):
    """One cycle in which only the named owner writes, optionally starting a CRS delay."""
    await FallingEdge(dut.clk_i)
    getattr(dut, f"{owner}_valid_i").value = 1
    getattr(dut, f"{owner}_tag_i").value = tag
    getattr(dut, f"{owner}_state_i").value = state
    dut.crs_wait_valid_i.value = int(crs_wait)
    dut.crs_wait_tag_i.value = tag
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    getattr(dut, f"{owner}_valid_i").value = 0
    dut.crs_wait_valid_i.value = 0


async def _wait_expiry(dut, limit, what):
    """Cycles from now to the next offered expiry, with ready high."""
    dut.expire_ready_i.value = 1
    for waited in range(1, limit + 1):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.expire_valid_o.value):
            return waited
    raise AssertionError(f"{what} not offered in {limit} cycles")


RETRY = 6


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def revisit_when_queue_full(dut):
    """Twelve tags expire in one tick while the expiry queue is held full. The hand must go
    back to the first tag it could not offer, so once ready returns every expiry follows within
    two cycles per tag plus the hand's pipeline, not a sweep later."""
    bench = await _direct_start(dut, timeout=2)
    tags = await _issue_silent(dut, bench, 12)
    wheel = dut.u_tracker.u_timer_wheel

    # Hold the queue full until the hand has been turned back a few times
    dut.expire_ready_i.value = 0
    revisits = 0
    for _ in range(8 * bench.tags):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        revisits += int(wheel.revisit.value)
        if revisits >= 4:
            break
    assert revisits >= 4, "the expiry queue never turned the hand back"

    # Take every expiry and fail its tag a cycle later, as the read-modify-write stage does
    seen = []
    fail_next = None
    for cycle in range(4 * bench.tags):
        await FallingEdge(dut.clk_i)
        dut.expire_ready_i.value = 1
        dut.rmw_valid_i.value = int(fail_next is not None)
        if fail_next is not None:
            dut.rmw_tag_i.value = fail_next
            dut.rmw_state_i.value = FAILED
        fail_next = None
        if int(dut.expire_valid_o.value):
            tag = int(dut.expire_tag_o.value)
            assert tag in tags and tag not in [t for t, _ in seen], f"expiry of tag {tag}"
            seen.append((tag, cycle))
            fail_next = tag
        await RisingEdge(dut.clk_i)
        if len(seen) == len(tags) and fail_next is None:
            break
    await FallingEdge(dut.clk_i)
    dut.rmw_valid_i.value = int(fail_next is not None)
    if fail_next is not None:
        dut.rmw_tag_i.value = fail_next
        dut.rmw_state_i.value = FAILED
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rmw_valid_i.value = 0
    dut._log.info("expiries after release (tag, cycle): %s", seen)
    assert len(seen) == len(tags), f"only {len(seen)} of {len(tags)} tags expired"
    bound = 2 * len(tags) + 8
    late = [(tag, when) for tag, when in seen if when > bound]
    assert not late, f"expiries later than {bound} cycles after release: {late}"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def crs_retry_event(dut):
    """A tag in RETRY gets its CRS retry event after the programmed delay, and a tag that stays
    in RETRY past its deadline expires like a waiting one."""
    delay = 3
    timeout = 40
    bench = await _direct_start(dut, timeout=timeout, delay=delay)
    period = bench.model.period
    for _ in range(3):
        (tag,) = await _issue_silent(dut, bench, 1)
        for _ in range(bench.rng.randrange(period)):
            await RisingEdge(dut.clk_i)
        await _owner_write(dut, "rmw", tag, RETRY, crs_wait=True)
        waited = await _wait_expiry(dut, (delay + 2) * period, "retry event")
        assert int(dut.expire_kind_o.value) == 2 and int(dut.expire_tag_o.value) == tag, \
            f"event kind {int(dut.expire_kind_o.value)} tag {int(dut.expire_tag_o.value)}"
        # One cycle of the wait above falls before the delay starts counting
        assert (delay - 1) * period <= waited <= delay * period + 8, \
            f"retry after {waited} cycles, tick {period}, delay {delay}"
        # The retry takes the tag back to WAITING, and the request is answered
        await _owner_write(dut, "rmw", tag, WAITING)
        await _owner_write(dut, "rmw", tag, COMPLETE)
        await _owner_write(dut, "pick", tag, STREAMING)
        await _owner_write(dut, "retire", tag, FREE)

    # A tag left in RETRY expires at its deadline, and its pending retry is dropped
    (tag,) = await _issue_silent(dut, bench, 1)
    await _owner_write(dut, "rmw", tag, RETRY)
    waited = await _wait_expiry(dut, (timeout + 2) * period, "expiry in RETRY")
    assert int(dut.expire_kind_o.value) == 0 and int(dut.expire_tag_o.value) == tag
    assert waited >= (timeout - 2) * period, f"expired after {waited} cycles, tick {period}"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def answer_meets_hand_free(dut):
    """A configuration write is answered in the cycle the hand frees a quarantined tag. The
    answer takes the free list slot and frees the write's tag in that cycle, and the hand goes
    back and frees its tag a few cycles later, so both are offered again."""
    timeout = 2
    bench = await _direct_start(dut, timeout=timeout)
    wheel = dut.u_tracker.u_timer_wheel
    write_bit = bench.issue_bits - bench.tag_bits - 12
    met = 0
    for _ in range(3):
        # Tags ended by a timeout wait in quarantine for the hand
        held = await _issue_silent(dut, bench, 6)
        for tag in held:
            await _owner_write(dut, "rmw", tag, FAILED)
            await _owner_write(dut, "pick", tag, STREAMING)
            await _owner_write(dut, "retire", tag, QUARANTINED)

        # A configuration write whose completion has arrived
        await FallingEdge(dut.clk_i)
        while not int(dut.free_valid_o.value):
            await FallingEdge(dut.clk_i)
        write = int(dut.free_tag_o.value)
        dut.issue_valid_i.value = 1
        dut.issue_i.value = (write << (bench.issue_bits - bench.tag_bits)) | (1 << write_bit)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.issue_valid_i.value = 0
        await _owner_write(dut, "rmw", write, COMPLETE)

        # Answer it in the cycle the hand wants to free a quarantined tag
        for _ in range(8 * bench.model.period * (timeout + 2)):
            if int(wheel.free_want.value):
                break
            await FallingEdge(dut.clk_i)
        assert int(wheel.free_want.value), "the hand never came to free a quarantined tag"
        hand_tag = int(wheel.free_tag_o.value)
        assert hand_tag in held, f"hand frees tag {hand_tag}, not one of {held}"
        dut.answer_valid_i.value = 1
        dut.answer_tag_i.value = write
        dut.answer_state_i.value = FREE
        await ReadOnly()
        assert not int(dut.u_tracker.hand_free.value), "the hand freed beside the answer"
        assert int(wheel.revisit.value), "the hand did not go back for its tag"
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.answer_valid_i.value = 0
        met += 1
        states = [int(dut.tag_state_o.value) >> (3 * tag) & 7 for tag in (write, hand_tag)]
        assert states[0] == FREE, f"answered tag {write} in state {states[0]}"

        # The hand frees its tag on the next visit, within its pipeline
        for waited in range(1, 9):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.u_tracker.hand_free.value):
                assert int(wheel.free_tag_o.value) == hand_tag
                break
        else:
            raise AssertionError(f"tag {hand_tag} not freed within 8 cycles of the answer")
        dut._log.info("hand freed tag %d %d cycles after the answer of tag %d", hand_tag,
                      waited, write)

        # Every quarantined tag is freed, and the tracker is idle again
        for _ in range(4 * bench.model.period * (timeout + 2)):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.outstanding_o.value) == 0:
                break
        assert int(dut.outstanding_o.value) == 0, \
            f"{int(dut.outstanding_o.value)} tags outstanding at idle"
        await FallingEdge(dut.clk_i)
    assert met == 3


class TickWatch:
    """Counts cycles from its creation, logs every wheel tick and every PRESCALER value the
    test drives, and predicts tick ends from the registers chapter's rule."""

    def __init__(self, dut, tags, prescaler):
        self.dut = dut
        self.floor = 2 * tags
        self.cycle = 0
        self.ticks = []
        self.shown = [(0, max(prescaler, self.floor))]
        cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if int(self.dut.tick_o.value):
                self.ticks.append(self.cycle)

    def program(self, value):
        """Drive a new PRESCALER from a falling edge. The register shows it from this cycle,
        which is the cycle after its APB access."""
        self.dut.tick_prescaler_i.value = value
        self.shown.append((self.cycle, max(value, self.floor)))
        return self.cycle

    def period_shown(self, cycle):
        return [value for start, value in self.shown if start <= cycle][-1]

    def predict(self, first, count):
        """Last cycles of count ticks from the one that starts in cycle first. A tick ends in
        the first of its cycles whose number reaches the period shown two cycles before."""
        ends = []
        cycle = first
        while len(ends) < count:
            if cycle - first + 1 >= self.period_shown(cycle - 2):
                ends.append(cycle)
                first = cycle + 1
            cycle += 1
        return ends

    async def until(self, cycle):
        while self.cycle < cycle:
            await FallingEdge(self.dut.clk_i)

    async def next_tick(self):
        seen = len(self.ticks)
        while len(self.ticks) == seen:
            await FallingEdge(self.dut.clk_i)
        return self.ticks[-1]


async def _tick_across_write(watch, into_tick, value):
    """Write PRESCALER into_tick cycles into the next tick and check the ends of that tick and
    the two after it against the rule. Returns the tick's first cycle, the write's cycle and
    the three ends."""
    start = await watch.next_tick() + 1
    await watch.until(start + into_tick - 1)
    written = watch.program(value)
    expected = watch.predict(start, 3)
    await watch.until(expected[-1] + 1)
    seen = [tick for tick in watch.ticks if tick >= start][:3]
    watch.dut._log.info("PRESCALER %d written in cycle %d of a tick: ends %s, expected %s",
                        value, into_tick, seen, expected)
    assert seen == expected, f"tick ends {seen}, expected {expected}"
    return start, written, expected


async def _timeouts_across_write(dut, bench, watch, before, after, timeout, delay):
    """A tag issued before a PRESCALER write, and a tag and a CRS delay started after it. The
    early tag keeps its deadline in ticks and the later ones get the range of the new tick."""
    shorter = min(before, after)
    await FallingEdge(dut.clk_i)
    watch.program(before)
    await watch.next_tick()
    start = await watch.next_tick() + 1
    await watch.until(start + 99)
    (early,) = await _issue_silent(dut, bench, 1)
    early_issue = watch.cycle - 1

    # Write in the middle of the next tick, so a shorter period cuts it and a longer one
    # stretches it
    await watch.until(early_issue + before + before // 2)
    written = watch.program(after)
    (late,) = await _issue_silent(dut, bench, 1)
    late_issue = watch.cycle - 1
    (crs,) = await _issue_silent(dut, bench, 1)
    crs_issue = watch.cycle - 1
    await _owner_write(dut, "rmw", crs, RETRY, crs_wait=True)
    crs_start = watch.cycle - 1

    # Take every event and answer it a cycle later, as the read-modify-write stage does
    seen = {}
    answer = None
    dut.expire_ready_i.value = 1
    limit = written + (timeout + 2) * max(before, after)
    while len(seen) < 4 or answer is not None:
        assert watch.cycle < limit, f"events by cycle {watch.cycle}: {seen}"
        await FallingEdge(dut.clk_i)
        dut.rmw_valid_i.value = int(answer is not None)
        if answer is not None:
            dut.rmw_tag_i.value, dut.rmw_state_i.value = answer
        answer = None
        if int(dut.expire_valid_o.value):
            kind = int(dut.expire_kind_o.value)
            tag = int(dut.expire_tag_o.value)
            assert (kind, tag) not in seen, f"second event of kind {kind} for tag {tag}"
            seen[(kind, tag)] = watch.cycle
            answer = (tag, WAITING if kind == EVENT_CRS_RETRY else FAILED)
    await FallingEdge(dut.clk_i)
    dut.rmw_valid_i.value = 0
    dut.expire_ready_i.value = 0
    dut._log.info("PRESCALER %d to %d in cycle %d: events %s", before, after, written, seen)
    expected = {(EVENT_EXPIRE, early), (EVENT_EXPIRE, late), (EVENT_EXPIRE, crs),
                (EVENT_CRS_RETRY, crs)}
    assert set(seen) == expected, f"events {sorted(seen)}, expected {sorted(expected)}"

    # The early tag fails within one tick of its deadline, and never before the shorter
    # period allows
    expired = seen[(EVENT_EXPIRE, early)]
    ticks = [tick for tick in watch.ticks if tick >= early_issue]
    assert ticks[timeout - 1] < expired <= ticks[timeout], \
        f"early tag failed in cycle {expired}, ticks after issue {ticks[:timeout + 1]}"
    assert expired - early_issue >= (timeout - 1) * shorter

    # The later tags and the CRS delay keep the range of the new period
    for tag, issued in ((late, late_issue), (crs, crs_issue)):
        waited = seen[(EVENT_EXPIRE, tag)] - issued
        assert (timeout - 1) * after <= waited <= (timeout + 1) * after + HAND_SLACK, \
            f"tag {tag} failed {waited} cycles after issue, tick {after}"
    waited = seen[(EVENT_CRS_RETRY, crs)] - crs_start
    assert (delay - 1) * after <= waited <= delay * after + 8, \
        f"CRS retry {waited} cycles after the CRS, tick {after}, delay {delay}"


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def prescaler_write_mid_tick(dut):
    """PRESCALER written in the middle of a tick, longer to shorter and shorter to longer. The
    tick in progress is held against the new period from the cycle the register shows it, and
    timeouts and CRS delays keep their ranges."""
    timeout = 4
    delay = 3
    bench = await _direct_start(dut, timeout=timeout, delay=delay, prescaler=4000)
    watch = TickWatch(dut, bench.tags, 4000)

    # Longer to shorter, past the new length: the tick ends two cycles after the register
    # shows the value
    _, written, ends = await _tick_across_write(watch, 3000, 1500)
    assert ends[0] == written + 2 and ends[1] - ends[0] == 1500

    # Shorter to longer: the tick in progress lasts the new length
    start, written, ends = await _tick_across_write(watch, 500, 3000)
    assert ends[0] - start + 1 == 3000 and ends[1] - ends[0] == 3000

    # Longer to shorter, before the new length: the tick lasts the new length
    start, written, ends = await _tick_across_write(watch, 200, 1100)
    assert ends[0] - start + 1 == 1100 and ends[1] - ends[0] == 1100

    # Written in the tick's last cycle but one: too late for that tick, which keeps its length
    start, written, ends = await _tick_across_write(watch, 1099, 4000)
    assert ends[0] - start + 1 == 1100 and ends[1] - ends[0] == 4000

    # Below the floor: clamped to twice the tag count
    _, written, ends = await _tick_across_write(watch, 2000, 100)
    assert ends[0] == written + 2 and ends[1] - ends[0] == watch.floor

    # Timeouts and CRS delays across a write, both ways
    await _timeouts_across_write(dut, bench, watch, 4000, 1500, timeout, delay)
    await _timeouts_across_write(dut, bench, watch, 1100, 3000, timeout, delay)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def void_tags_skip_quarantine(dut):
    """While the port is contained the tag limit does not hold, and a tag issued then is freed
    at retire even when the sequencer asks for quarantine. Once the link is lost every
    quarantined tag leaves quarantine at the hand's next visit. A tag issued while running
    afterwards is held for its whole quarantine again."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    limit = 8
    await bench.start(tag_limit=limit, timeout=3, ten_bit=1)
    model = bench.model
    period = model.period
    bench.flush_rate = 0.3
    bench.silent_rate = 0.1

    # Running: flushed, failed and timed-out tags quarantine in full
    await bench.run(3 * period)
    assert model.by_state[QUARANTINED], "no tag quarantined while running"
    held_running = list(model.by_state[QUARANTINED].items)

    # Contained with the link up: past the limit, and issued tags skip quarantine
    bench.contained = 1
    most = 0
    retired_void = 0
    for _ in range(period):
        before = {tag for tag in range(bench.tags) if model.void[tag]
                  and model.state[tag] == STREAMING}
        await bench.cycle_once()
        retired_void += sum(1 for tag in before if model.state[tag] == FREE)
        most = max(most, model.outstanding)
    assert most > limit, f"at most {most} tags out while contained, limit {limit}"
    assert retired_void > 0, "no tag issued while contained was retired"
    still_held = [tag for tag in held_running
                  if model.state[tag] == QUARANTINED and not model.void[tag]]
    dut._log.info("contained: %d tags out at most, %d void retires, %d running quarantines "
                  "still held", most, retired_void, len(still_held))

    # Link lost: the hand frees every quarantined tag within a tick period
    bench.link_lost = 1
    bench.issue_hold = True
    await bench.run(2 * period)
    assert not model.by_state[QUARANTINED], "quarantined tags left after link loss"
    assert model.void_releases > 0, "no quarantined tag freed for a lost link"

    # Running again: quarantines are held in full, as the model checks at each release
    bench.link_lost = 0
    bench.contained = 0
    bench.issue_hold = False
    releases = len(model.releases)
    await bench.run(9 * period)
    assert len(model.releases) > releases, "no quarantine ended while running"
    bench.report()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def lend_quarantined_tags(dut):
    """With the link up through containment every usable tag is flushed into quarantine, yet
    pieces issued while contained still get tags: each borrows a quarantined tag, which goes
    back to quarantine with its own end when the piece is answered. After the release no
    quarantined tag is offered, and every quarantine ends no earlier than its own issue
    allows, as the model checks at each release."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    await bench.start(tag_limit=0, timeout=4, ten_bit=0)
    model = bench.model
    period = model.period
    usable = min(bench.tags, 256)

    # Running: every usable tag goes out and waits
    bench.silent_rate = 1.0
    await bench.run_until(lambda: model.outstanding == usable, 4 * usable, "all usable tags out")
    bench.issue_hold = True
    await bench.run(8)

    # Contained with the link up: waiting tags are flushed into quarantine, and so is every
    # piece issued now
    bench.contained = 1
    bench.issue_hold = False
    bench.silent_rate = 0.0
    bench.ur_rate = 0.0
    bench.check_fail_rate = 0.0
    bench.flush_rate = 1.0
    for tag in model.by_state[WAITING].items:
        bench.answerable.add(tag)
    await bench.run(2 * usable)
    first_loans = model.loans
    assert first_loans > 0, "no quarantined tag lent while contained"
    assert not model.by_state[FREE] or all(tag >= usable for tag in model.by_state[FREE].items), \
        "a usable tag was freed while contained"
    await bench.run(period)
    assert model.loans > first_loans + period // 8, \
        f"only {model.loans - first_loans} loans in {period} cycles"
    assert model.outstanding == usable, f"{model.outstanding} tags out, {usable} usable"

    # Released: loans stop and the quarantines end on their own deadlines
    bench.issue_hold = True
    await bench.run(16)
    bench.contained = 0
    bench.issue_hold = False
    bench.silent_rate = 0.0
    bench.flush_rate = 0.0
    loans = model.loans
    releases = len(model.releases)
    await bench.run(9 * period)
    assert model.loans == loans, "a tag was lent after the release"
    assert len(model.releases) > releases, "no quarantine ended after the release"
    dut._log.info("%d loans, %d releases", loans, len(model.releases) - releases)
    bench.report()
