"""Unit tests of the port error log and the containment state machine."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from contain_model import (
    CONTAIN_COUNT,
    CONTAIN_CTRL,
    CONTAIN_STATUS,
    CONTAINED,
    CREDIT_STALL,
    CREDIT_STALL_REG,
    CTRL_FATAL_MSG,
    CTRL_NONFATAL_MSG,
    CTRL_RELEASE,
    CTRL_STATE_IRQ,
    CTRL_TRIGGER,
    ERR_COUNT,
    ERR_FIRST,
    ERR_IRQ_ENABLE,
    ERR_MASK,
    ERR_SEVERITY0,
    ERR_SEVERITY1,
    ERR_STATUS,
    FLUSHING,
    IRQ_EVENT,
    KINDS,
    LATE_DROPPED,
    LINK_DOWN,
    MASK32,
    MSG_ERR_COR,
    MSG_ERR_FATAL,
    MSG_ERR_NONFATAL,
    RUNNING,
    RX_OVERFLOW,
    SOURCE_LINK,
    SOURCES,
    TIMEOUT,
    UNEXPECTED_CPL,
    RETRY,
    WAITING,
    ErrorLogModel,
    PortStub,
    make_rng,
)

PERIOD_NS = 10
FATAL_KINDS = (RX_OVERFLOW, CREDIT_STALL, LINK_DOWN)


class Bench:
    """Drives the error block and the state machine cycle by cycle and checks what they show."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = make_rng(seed)
        self.tags = len(dut.tag_state_i) // 3
        self.model = ErrorLogModel()
        self.port = PortStub(self.tags, self.rng)
        self.cycle = 0
        self.reports = []
        self.access = None
        self.late = False
        self.link_up = True
        self.dma_busy = False
        self.queues_empty = True
        self.write_idle = True
        self.event_ready_rate = 1.0
        self.issue_rate = 0.0
        self.issue_now = False
        self.link_lost = 0
        self.records = []
        self.state = RUNNING
        self.state_changes = []
        self.flushes = []
        self.issued_at = {}
        self.read_value = None
        self.read_error = None
        self.read_state = None
        self.answer_due = None
        self.problems = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start())
        dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    def drive_idle(self):
        dut = self.dut
        dut.kinds_i.value = 0
        dut.hdr_i.value = 0
        dut.late_dropped_i.value = 0
        dut.reg_valid_i.value = 0
        dut.reg_write_i.value = 0
        dut.reg_offset_i.value = 0
        dut.reg_wdata_i.value = 0
        dut.reg_strb_i.value = 0
        dut.link_up_i.value = 1
        dut.dma_busy_i.value = 0
        dut.queues_empty_i.value = 1
        dut.write_idle_i.value = 1
        dut.issue_valid_i.value = 0
        dut.issue_tag_i.value = 0
        dut.tag_state_i.value = 0
        dut.flush_ready_i.value = 0
        dut.event_ready_i.value = 1

    def error(self, text):
        self.problems.append(f"cycle {self.cycle}: {text}")

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)

        # Inputs of this cycle
        kinds = 0
        headers = 0
        hdr_bits = 128
        kind_bits = KINDS
        for source, bits, header in self.reports:
            kinds |= bits << (kind_bits * source)
            headers |= header << (hdr_bits * source)
        dut.kinds_i.value = kinds
        dut.hdr_i.value = headers
        dut.late_dropped_i.value = int(self.late)
        if self.access is not None:
            write, offset, wdata, strb = self.access
            dut.reg_valid_i.value = 1
            dut.reg_write_i.value = int(write)
            dut.reg_offset_i.value = offset
            dut.reg_wdata_i.value = wdata
            dut.reg_strb_i.value = strb
        else:
            dut.reg_valid_i.value = 0
            dut.reg_write_i.value = 0
        issue_tag = None
        if self.issue_now or (self.issue_rate and self.rng.random() < self.issue_rate):
            free = self.port.issue_candidates()
            if free:
                issue_tag = self.rng.choice(free)
        self.issue_now = False
        dut.issue_valid_i.value = int(issue_tag is not None)
        dut.issue_tag_i.value = issue_tag if issue_tag is not None else 0
        dut.tag_state_i.value = self.port.packed_states()
        flush_ready = self.port.flush_ready()
        dut.flush_ready_i.value = int(flush_ready)
        dut.link_up_i.value = int(self.link_up)
        dut.dma_busy_i.value = int(self.dma_busy)
        dut.queues_empty_i.value = int(self.queues_empty)
        dut.write_idle_i.value = int(self.write_idle)
        event_ready = self.rng.random() < self.event_ready_rate
        dut.event_ready_i.value = int(event_ready)

        await ReadOnly()

        # Outputs of this cycle
        state = int(dut.state_o.value)
        contained = int(dut.contained_o.value)
        self.link_lost = int(dut.link_lost_o.value)
        if self.link_lost and not contained:
            self.error("link lost shown while running")
        if contained != int(state != RUNNING) or int(dut.link_disable_o.value) != contained:
            self.error(f"state {state} with contained {contained} and link disable "
                       f"{int(dut.link_disable_o.value)}")
        if state != self.state:
            self.state_changes.append((self.cycle, self.state, state))
            if state == RUNNING:
                if not self.port.settled():
                    self.error("released with tags not yet answered")
                if self.dma_busy or not self.queues_empty or not self.write_idle:
                    self.error("released with the DMA master, queues or write engine busy")
            self.state = state
        flush_taken = None
        if int(dut.flush_valid_o.value):
            if state == RUNNING:
                self.error("flush while running")
            if int(dut.flush_kind_o.value) != 1:
                self.error("flush event of the wrong kind")
            if flush_ready:
                flush_taken = int(dut.flush_tag_o.value)
                self.flushes.append((self.cycle, flush_taken))
        if int(dut.event_valid_o.value) and event_ready:
            self.records.append((self.cycle, int(dut.event_kind_o.value),
                                 int(dut.event_data_o.value)))
        if self.answer_due is not None:
            if not self.answer_due:
                self.read_value = int(dut.reg_rdata_o.value)
            self.read_error = int(dut.reg_error_o.value)
        self.answer_due = None if self.access is None else self.access[0]

        if issue_tag is not None:
            self.issued_at[issue_tag] = self.cycle
        self.port.step(flush_taken, issue_tag)
        self.reports = []
        self.access = None
        self.late = False
        await RisingEdge(dut.clk_i)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def read(self, offset):
        # The answer leaves the error block in the cycle after its request
        self.access = (False, offset, 0, 0)
        await self.tick()
        self.read_state = self.state
        await self.tick()
        return self.read_value, self.read_error

    async def write(self, offset, value, strb=0xF):
        self.access = (True, offset, value, strb)
        await self.tick()
        self.model.write(offset, value)
        await self.tick()
        if self.read_error:
            self.error(f"write to {offset:#x} answered with an error")

    async def check_registers(self, release_pending=False):
        await self.idle(4)
        for offset in self.model.readable_offsets():
            value, error = await self.read(offset)
            expected = self.model.read(offset, self.read_state, release_pending)
            if error or value != expected:
                self.error(f"register {offset:#x} reads {value:#x} (error {error}), "
                           f"expected {expected:#x}")

    async def occur(self, reports):
        """Drive one cycle of reports and account them in the model."""
        self.reports = reports
        trigger = self.model.occur(reports)
        await self.tick()
        return trigger

    def random_header(self):
        return self.rng.getrandbits(128)

    def require_flag_edges(self):
        """The contained flag was compared with the state on its way up and down."""
        rises = sum(1 for _, old, _ in self.state_changes if old == RUNNING)
        falls = sum(1 for _, _, new in self.state_changes if new == RUNNING)
        if not rises or not falls:
            self.error(f"contained flag rose {rises} and fell {falls} times")

    def finish(self):
        assert not self.problems, "\n".join(self.problems[:20])


async def make_bench(dut):
    bench = Bench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    return bench


async def program_non_fatal(bench):
    """Every kind non-fatal and no message containment, so only the log is under test."""
    await bench.write(ERR_SEVERITY0, 0x5555_5555)
    await bench.write(ERR_SEVERITY1, 1)
    await bench.write(CONTAIN_CTRL, 0)


@cocotb.test()
async def error_records(dut):
    """Every kind with status, count, first header, mask, W1C and RC, two in one cycle."""
    bench = await make_bench(dut)
    rng = bench.rng
    await bench.check_registers()
    await program_non_fatal(bench)

    # Two sources of one kind in one cycle count two
    first_header = bench.random_header()
    await bench.occur([(0, 1 << UNEXPECTED_CPL, first_header),
                       (1, 1 << UNEXPECTED_CPL, bench.random_header())])
    await bench.check_registers()
    if bench.model.counts[UNEXPECTED_CPL] != 2:
        bench.error("model miscounted two occurrences in one cycle")

    # Each kind alone, from a random source, after the log is re-armed
    for kind in range(KINDS):
        await bench.write(ERR_FIRST, 1 << 31)
        header = bench.random_header()
        await bench.occur([(rng.randrange(SOURCES), 1 << kind, header)])
        await bench.check_registers()

    # Random bursts with a random mask, then random clears
    for _ in range(12):
        await bench.write(ERR_MASK, rng.getrandbits(KINDS) & rng.getrandbits(KINDS))
        for _ in range(rng.randint(1, 24)):
            reports = []
            for source in rng.sample(range(SOURCES), rng.randint(0, 4)):
                bits = 0
                for _ in range(rng.randint(1, 2)):
                    bits |= 1 << rng.randrange(KINDS)
                reports.append((source, bits, bench.random_header()))
            bench.late = rng.random() < 0.3
            if bench.late:
                bench.model.late_dropped += 1
            await bench.occur(reports)
        await bench.check_registers()
        await bench.write(ERR_STATUS, rng.getrandbits(KINDS))
        if rng.random() < 0.5:
            await bench.write(ERR_FIRST, 1 << 31)
        for kind in rng.sample(range(KINDS), 4):
            await bench.write(ERR_COUNT + 4 * kind, rng.getrandbits(32), rng.getrandbits(4))
        if rng.random() < 0.3:
            await bench.write(LATE_DROPPED, 0)
        await bench.check_registers()

    # Strobes apply to RW and W1C fields, byte by byte
    await bench.write(ERR_MASK, 0)
    await bench.occur([(2, (1 << KINDS) - 1, bench.random_header())])
    await bench.idle(3)
    bench.access = (True, ERR_STATUS, 0xFFFF_FFFF, 0x1)
    await bench.tick()
    bench.model.status &= ~0xFF
    bench.access = (True, ERR_MASK, 0xFFFF_FFFF, 0x4)
    await bench.tick()
    bench.model.mask = 0x1_0000
    await bench.check_registers()

    # Counters saturate: two occurrences in one cycle on a counter one below the top. The
    # counter is preset through the simulator, because 2^32 occurrences take too long.
    await bench.idle(4)
    await FallingEdge(dut.clk_i)
    counts = dut.u_err_log.count_q
    near_top = MASK32 - 1
    value = int(counts.value) & ~(MASK32 << (32 * UNEXPECTED_CPL))
    counts.value = value | near_top << (32 * UNEXPECTED_CPL)
    bench.model.counts[UNEXPECTED_CPL] = near_top
    await bench.occur([(0, 1 << UNEXPECTED_CPL, bench.random_header()),
                       (1, 1 << UNEXPECTED_CPL, bench.random_header())])
    await bench.check_registers()
    if bench.model.counts[UNEXPECTED_CPL] != MASK32:
        bench.error("model did not saturate")

    # Credit-stall limit, 24 bits
    await bench.write(CREDIT_STALL_REG, rng.getrandbits(32))
    await bench.check_registers()

    # Offsets without a register answer with an error
    for offset in (0x28, 0x2C, 0x44, 0x48, 0x7C, 0x80 + 4 * KINDS, 0xFC):
        _, error = await bench.read(offset)
        if not error:
            bench.error(f"offset {offset:#x} holds no register but answers without error")
    if bench.state != RUNNING:
        bench.error("a non-fatal error started containment")
    bench.finish()


async def wait_state(bench, state, limit):
    for _ in range(limit):
        if bench.state == state:
            return True
        await bench.tick()
    return bench.state == state


async def release(bench):
    await bench.write(CONTAIN_CTRL, CTRL_RELEASE | (bench.model.read(CONTAIN_CTRL) & ~CTRL_RELEASE))
    return await wait_state(bench, RUNNING, 4 * bench.tags + 16)


@cocotb.test()
async def contain_triggers(dut):
    """Each trigger starts containment, and each non-trigger does not."""
    bench = await make_bench(dut)
    tags = bench.tags
    entered = 0

    async def expect(started, what, within=4):
        nonlocal entered
        for _ in range(within):
            await bench.tick()
        if started:
            if bench.state != FLUSHING:
                bench.error(f"{what}: state {bench.state}, expected flushing")
                return
            entered += 1
            bench.model.contain_count = entered
            if not await wait_state(bench, CONTAINED, 2 * tags + 8):
                bench.error(f"{what}: flush of an idle port did not finish")
            value, _ = await bench.read(CONTAIN_STATUS)
            if value != CONTAINED:
                bench.error(f"{what}: CONTAIN_STATUS reads {value}")
            if not await release(bench):
                bench.error(f"{what}: release did not take effect")
        elif bench.state != RUNNING:
            bench.error(f"{what}: containment started")
            await release(bench)

    # Fatal kinds at their reset severity
    for kind in FATAL_KINDS:
        if kind == LINK_DOWN:
            continue
        bench.reports = [(bench.rng.randrange(SOURCES), 1 << kind, bench.random_header())]
        bench.model.occur(bench.reports)
        await expect(True, f"fatal kind {kind}", within=4)

    # Link down while running, then link up after release
    bench.link_up = False
    bench.model.occur([(SOURCE_LINK, 1 << LINK_DOWN, 0)])
    await expect(True, "link down", within=5)
    bench.link_up = True
    await bench.idle(2)

    # A link that falls while contained is not an error
    await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
    await wait_state(bench, FLUSHING, 4)
    entered += 1
    bench.model.contain_count = entered
    bench.link_up = False
    await bench.idle(10)
    bench.link_up = True
    await wait_state(bench, CONTAINED, 2 * tags + 8)
    await release(bench)
    await bench.check_registers()

    # Messages by CONTAIN_CTRL
    for control, kind, started in ((CTRL_FATAL_MSG, MSG_ERR_FATAL, True),
                                   (0, MSG_ERR_FATAL, False),
                                   (CTRL_NONFATAL_MSG, MSG_ERR_NONFATAL, True),
                                   (CTRL_FATAL_MSG, MSG_ERR_NONFATAL, False),
                                   (CTRL_FATAL_MSG | CTRL_NONFATAL_MSG, MSG_ERR_COR, False)):
        await bench.write(CONTAIN_CTRL, control)
        bench.reports = [(4, 1 << kind, bench.random_header())]
        bench.model.occur(bench.reports)
        await expect(started, f"message kind {kind} with control {control:#x}", within=4)

    # Severity and mask
    await bench.write(CONTAIN_CTRL, CTRL_FATAL_MSG)
    severity = list(bench.model.severity)
    severity[TIMEOUT] = 3
    severity[RX_OVERFLOW] = 1
    await bench.write(ERR_SEVERITY0, sum(level << (2 * kind) for kind, level in
                                         enumerate(severity[:16])))
    for kind, started in ((TIMEOUT, True), (RX_OVERFLOW, False)):
        bench.reports = [(1, 1 << kind, bench.random_header())]
        bench.model.occur(bench.reports)
        await expect(started, f"kind {kind} with severity {severity[kind]}", within=4)
    await bench.write(ERR_MASK, 1 << CREDIT_STALL)
    bench.reports = [(3, 1 << CREDIT_STALL, bench.random_header())]
    bench.model.occur(bench.reports)
    await expect(False, "masked fatal kind", within=4)
    await bench.write(ERR_MASK, 0)

    # Software trigger, and a trigger while contained has no further effect
    await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
    await wait_state(bench, FLUSHING, 3)
    entered += 1
    bench.model.contain_count = entered
    bench.reports = [(0, 1 << CREDIT_STALL | 1 << RX_OVERFLOW, bench.random_header())]
    bench.model.occur(bench.reports)
    await bench.tick()
    await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
    await wait_state(bench, CONTAINED, 2 * tags + 8)
    await release(bench)
    await bench.check_registers()

    await bench.write(CONTAIN_COUNT, 0)
    await bench.check_registers()
    bench.require_flag_edges()
    bench.finish()


async def run_containment(bench, trigger_by_report, bound):
    """Traffic, a trigger, pieces that issue behind the walk, then release. Checks the answer time."""
    rng = bench.rng
    port = bench.port
    # Most tags waiting at the trigger, then expiries that compete with the flushes
    port.complete_rate = 0.005
    port.crs_rate = 0.002
    port.expire_rate = 0.02
    bench.issue_rate = 0.8
    await bench.idle(rng.randint(100, 300))

    trigger_cycle = bench.cycle
    waiting = [tag for tag in range(bench.tags) if port.state[tag] in (WAITING, RETRY)]
    retrying = sum(1 for tag in waiting if port.state[tag] == RETRY)
    if trigger_by_report:
        bench.reports = [(rng.randrange(SOURCES), 1 << RX_OVERFLOW, bench.random_header())]
        bench.model.occur(bench.reports)
        await bench.tick()
    else:
        await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
    port.complete_rate = 0.0
    port.crs_rate = 0.0
    port.expire_rate = 0.4

    # Pieces still queued in the port take tags for a while after the trigger
    late_issue = rng.randint(0, 150)
    bench.issue_rate = 0.05
    await bench.idle(late_issue)
    bench.issue_rate = 0.0
    late_pieces = [(tag, at) for tag, at in bench.issued_at.items() if at > trigger_cycle]

    # Release written early, while the flush may still run
    await bench.write(CONTAIN_CTRL, CTRL_RELEASE | CTRL_FATAL_MSG)
    value, _ = await bench.read(CONTAIN_CTRL)
    if bench.state != RUNNING and not value & CTRL_RELEASE:
        bench.error("RELEASE does not read 1 while the release waits")
    if not await wait_state(bench, RUNNING, 8 * bench.tags + 400):
        bench.error(f"release never took effect, state {bench.state}")

    latest = 0
    for tag in waiting:
        left = port.left_waiting_at.get(tag)
        if left is not None and left >= trigger_cycle:
            latest = max(latest, left - trigger_cycle)
        if left is None or left < trigger_cycle:
            bench.error(f"tag {tag} waiting at the trigger never left WAITING")
        elif left - trigger_cycle > bound:
            bench.error(f"tag {tag} flushed {left - trigger_cycle} cycles after the trigger, "
                        f"bound {bound}")
    for tag, at in late_pieces:
        left = port.left_waiting_at.get(tag)
        if left is None or left < at:
            bench.error(f"tag {tag} issued behind the walk was never flushed")
        elif left - at > 2 * bound:
            bench.error(f"tag {tag} issued behind the walk flushed after {left - at} cycles")
    bench.dut._log.info(f"{len(waiting)} tags waiting at the trigger ({retrying} in a CRS "
                        f"delay), the last left WAITING "
                        f"{latest} cycles after it (bound {bound})")
    return len(waiting), len(late_pieces)


@cocotb.test()
async def flush_walk(dut):
    """Every waiting tag is flushed within the bound, under expiry contention, three times over."""
    bench = await make_bench(dut)
    bound = 4 * bench.tags + 16
    rounds = 3
    counted = [0, 0]
    for index in range(rounds):
        waiting, late = await run_containment(bench, index % 2 == 0, bound)
        counted[0] += waiting
        counted[1] += late
    bench.model.contain_count = rounds
    bench.port.expire_rate = 0.0
    await bench.idle(300)
    value, _ = await bench.read(CONTAIN_COUNT)
    if value != rounds:
        bench.error(f"CONTAIN_COUNT reads {value}, expected {rounds}")
    if counted[0] < rounds:
        bench.error(f"only {counted[0]} tags were waiting at the triggers")
    stale = bench.port.stale_flushes
    dut._log.info(f"{counted[0]} tags waiting at the triggers, {counted[1]} issued behind "
                  f"the walk, {len(bench.flushes)} flushes, {stale} found the tag gone")
    bench.require_flag_edges()
    bench.finish()


@cocotb.test()
async def flush_slow_taker(dut):
    """Received packets hold the engine's event slot for 4 to 16 cycles at a time, so flushes
    wait at the walk for several cycles. Every tag waiting at the trigger or issued behind the
    walk is still flushed. A second episode then stays contained for more than 2^16 cycles,
    with no release written, and the port leaves only on a release."""
    bench = await make_bench(dut)
    tags = bench.tags
    bench.port.packet_rate = 0.15

    # A flush can wait a whole packet, up to 16 cycles, on top of the engine's every fourth cycle
    bound = (4 + 16) * tags + 16
    waiting, late = await run_containment(bench, True, bound)
    if not waiting:
        bench.error("no tag was waiting at the trigger")
    stale = bench.port.stale_flushes
    bench.port.packet_rate = 0.0
    bench.port.expire_rate = 0.0

    await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
    if not await wait_state(bench, CONTAINED, 2 * tags + 8):
        bench.error(f"second containment did not reach contained, state {bench.state}")

    # The inputs hold still while the port waits, so the bench does not step every cycle
    held = (1 << 16) + 100
    await ClockCycles(dut.clk_i, held)
    bench.cycle += held
    value, _ = await bench.read(CONTAIN_STATUS)
    if value != CONTAINED or bench.state != CONTAINED:
        bench.error(f"CONTAIN_STATUS reads {value} after {held} cycles without a release")
    if not await release(bench):
        bench.error("release after the long episode did not take effect")
    bench.model.contain_count = 2
    await bench.check_registers()
    dut._log.info(f"{waiting} tags waiting at the first trigger, {late} issued behind the "
                  f"walk, {stale} flushes found the tag gone")
    bench.require_flag_edges()
    bench.finish()


@cocotb.test()
async def release_rules(dut):
    """Release written too early waits for the flush, the queues and the DMA master."""
    bench = await make_bench(dut)
    port = bench.port
    tags = bench.tags

    # Release while running is ignored
    await bench.write(CONTAIN_CTRL, CTRL_RELEASE | CTRL_FATAL_MSG)
    value, _ = await bench.read(CONTAIN_CTRL)
    if value & CTRL_RELEASE:
        bench.error("RELEASE reads 1 while running")

    # A tag held streaming keeps the flush from finishing
    port.state[3] = WAITING
    port.hold_streaming = True
    await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
    await bench.idle(4)
    await bench.write(CONTAIN_CTRL, CTRL_RELEASE | CTRL_FATAL_MSG)
    await bench.idle(6 * tags)
    if bench.state != FLUSHING:
        bench.error(f"state {bench.state} while a tag still streams, expected flushing")
    value, _ = await bench.read(CONTAIN_CTRL)
    if not value & CTRL_RELEASE:
        bench.error("RELEASE does not read 1 while the flush runs")

    # DMA busy keeps the port contained
    bench.dma_busy = True
    port.hold_streaming = False
    if not await wait_state(bench, CONTAINED, 4 * tags):
        bench.error(f"flush did not finish, state {bench.state}")
    await bench.idle(6 * tags)
    if bench.state != CONTAINED:
        bench.error(f"state {bench.state} with DMA busy, expected contained")

    # Queues not empty keep it contained too
    bench.queues_empty = False
    bench.dma_busy = False
    await bench.idle(6 * tags)
    if bench.state != CONTAINED:
        bench.error(f"state {bench.state} with queues not empty, expected contained")
    # So does a write engine that still streams accepted bursts
    bench.queues_empty = True
    bench.write_idle = False
    await bench.idle(6 * tags)
    if bench.state != CONTAINED:
        bench.error(f"state {bench.state} with the write engine busy, expected contained")
    bench.write_idle = True
    if not await wait_state(bench, RUNNING, 2 * tags + 8):
        bench.error("release did not take effect once the port was idle")
    value, _ = await bench.read(CONTAIN_CTRL)
    if value & CTRL_RELEASE:
        bench.error("RELEASE still reads 1 after the release")

    # A second containment, and a release written after the flush
    await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
    if not await wait_state(bench, CONTAINED, 2 * tags + 8):
        bench.error("second containment did not reach contained")
    await bench.idle(20)
    if bench.state != CONTAINED:
        bench.error("contained port left without a release")
    if not await release(bench):
        bench.error("second release did not take effect")
    bench.model.contain_count = 2
    await bench.check_registers()
    bench.require_flag_edges()
    bench.finish()


@cocotb.test()
async def event_records(dut):
    """IRQ_EVENT records for enabled kinds under back-pressure, and containment state records."""
    bench = await make_bench(dut)
    rng = bench.rng
    await program_non_fatal(bench)
    enable = rng.getrandbits(KINDS) | 1 << UNEXPECTED_CPL
    mask = rng.getrandbits(KINDS) & ~(1 << UNEXPECTED_CPL)
    await bench.write(ERR_IRQ_ENABLE, enable)
    await bench.write(ERR_MASK, mask)
    bench.event_ready_rate = 0.3

    occurred = {}
    cycles_with = {}
    for _ in range(300):
        reports = []
        for source in rng.sample(range(SOURCES), rng.randint(0, 2)):
            reports.append((source, 1 << rng.randrange(KINDS), bench.random_header()))
        for kind in range(KINDS):
            if bench.model.events(reports) >> kind & 1:
                occurred[kind] = bench.cycle
                cycles_with[kind] = cycles_with.get(kind, 0) + 1
        await bench.occur(reports)
    bench.event_ready_rate = 1.0
    await bench.idle(KINDS * 4)

    sent = {}
    for cycle, kind_field, data in bench.records:
        kind = data & 0x1F
        if kind_field != IRQ_EVENT:
            bench.error(f"record of kind {kind_field}")
        if data >> 16 & 1:
            bench.error("containment record while STATE_IRQ is clear")
            continue
        if kind not in occurred:
            bench.error(f"record for kind {kind}, which had no enabled unmasked occurrence")
            continue
        if (data >> 8) & 3 != bench.model.severity[kind]:
            bench.error(f"record for kind {kind} carries severity {(data >> 8) & 3}")
        sent.setdefault(kind, []).append(cycle)
    for kind, last in occurred.items():
        cycles = sent.get(kind, [])
        if not cycles or cycles[-1] < last + 2:
            bench.error(f"kind {kind} occurred at cycle {last} with no record after it")
        if len(cycles) > cycles_with[kind]:
            bench.error(f"kind {kind} sent {len(cycles)} records for {cycles_with[kind]} cycles")

    # Containment state records
    bench.records = []
    await bench.write(CONTAIN_CTRL, CTRL_STATE_IRQ | CTRL_TRIGGER)
    await wait_state(bench, CONTAINED, 2 * bench.tags + 8)
    await bench.write(CONTAIN_CTRL, CTRL_STATE_IRQ | CTRL_RELEASE)
    await wait_state(bench, RUNNING, 2 * bench.tags + 8)
    await bench.idle(8)
    states = [data & 3 for _, _, data in bench.records if data >> 16 & 1]
    if states != [FLUSHING, CONTAINED, RUNNING]:
        bench.error(f"containment records show states {states}")
    bench.finish()


@cocotb.test()
async def release_behind_issue(dut):
    """A contained port with RELEASE pending is held back by the queues until the cycle in
    which a piece takes a tag, or a few cycles before or after it. The release must wait for
    the flush of that piece, whatever the distance."""
    bench = await make_bench(dut)
    tags = bench.tags
    for distance in range(-3, 4):
        await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
        if not await wait_state(bench, CONTAINED, 4 * tags + 16):
            bench.error(f"distance {distance}: flush did not finish")
        await bench.idle(2 * tags + bench.rng.randrange(tags))
        bench.queues_empty = False
        await bench.write(CONTAIN_CTRL, CTRL_RELEASE | CTRL_FATAL_MSG)
        await bench.idle(4)
        if distance <= 0:
            bench.issue_now = True
            await bench.idle(-distance)
            bench.queues_empty = True
        else:
            bench.queues_empty = True
            await bench.idle(distance)
            bench.issue_now = True
        if not await wait_state(bench, RUNNING, 4 * tags + 16):
            bench.error(f"distance {distance}: release did not take effect")
        await bench.idle(8)
    bench.require_flag_edges()
    bench.finish()


@cocotb.test()
async def issued_piece_flushed_at_once(dut):
    """Pieces that take a tag one at a time while the port is contained, as under a tag limit
    of 1, are each flushed within a few cycles instead of when the walk comes back. Link lost
    shows while link_up_i is low and the port contained, and clears at the release."""
    bench = await make_bench(dut)
    tags = bench.tags
    bench.port.pick_rate = 1.0
    await bench.write(CONTAIN_CTRL, CTRL_TRIGGER | CTRL_FATAL_MSG)
    if not await wait_state(bench, CONTAINED, 4 * tags + 16):
        bench.error("flush did not finish")
    bound = 8
    worst = 0
    for _ in range(4 * tags):
        bench.issue_now = True
        await bench.tick()
        issued = max(bench.issued_at, key=bench.issued_at.get)
        start = bench.cycle
        while not any(tag == issued and cycle >= bench.issued_at[issued]
                      for cycle, tag in bench.flushes[-4:]):
            if bench.cycle - start > 2 * tags + 8:
                break
            await bench.tick()
        waited = bench.cycle - start
        worst = max(worst, waited)
        await bench.idle(bench.rng.randrange(2, 12))
    if worst > bound:
        bench.error(f"an issued piece waited {worst} cycles for its flush, bound {bound}")
    dut._log.info("issued pieces flushed within %d cycles", worst)

    # Link lost while the link is down and the port contained, cleared at the release
    if bench.link_lost:
        bench.error("link lost shown with the link up")
    bench.link_up = False
    await bench.idle(4)
    if not bench.link_lost:
        bench.error("link lost not shown 4 cycles after link_up_i fell while contained")
    if not await release(bench):
        bench.error("release did not take effect")
    await bench.idle(2)
    if bench.link_lost:
        bench.error("link lost still shown after the release")
    bench.require_flag_edges()
    bench.finish()
