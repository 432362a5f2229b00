"""Models of the port error block, written from the register chapter, and of the units around it."""

import random

MASK32 = 0xFFFF_FFFF
KINDS = 17
SOURCES = 8
SOURCE_LINK = 7

# Kinds, in register bit order
MALFORMED_TLP = 0
UNEXPECTED_CPL = 1
POISONED_CPL = 2
POISONED_REQ = 3
UR_CPL = 4
CA_CPL = 5
CRS_CPL = 6
TIMEOUT = 7
CPL_MISMATCH = 8
RX_OVERFLOW = 9
CREDIT_STALL = 10
DMA_AXI_ERROR = 11
LINK_DOWN = 12
UNSUPPORTED_REQ = 13
MSG_ERR_COR = 14
MSG_ERR_NONFATAL = 15
MSG_ERR_FATAL = 16

# Severity at reset: 0 correctable, 1 non-fatal, 2 fatal
SEVERITY_RESET = [1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 1, 2, 1, 0, 1, 2]

# Register offsets of the port error and containment block
ERR_STATUS = 0x00
ERR_MASK = 0x04
ERR_SEVERITY0 = 0x08
ERR_SEVERITY1 = 0x0C
ERR_FIRST = 0x10
ERR_HEADER0 = 0x14
ERR_IRQ_ENABLE = 0x24
CONTAIN_CTRL = 0x30
CONTAIN_STATUS = 0x34
CREDIT_STALL_REG = 0x38
CONTAIN_COUNT = 0x3C
LATE_DROPPED = 0x40
ERR_COUNT = 0x80

CTRL_TRIGGER = 1 << 0
CTRL_RELEASE = 1 << 1
CTRL_FATAL_MSG = 1 << 2
CTRL_NONFATAL_MSG = 1 << 3
CTRL_STATE_IRQ = 1 << 4

RUNNING = 0
FLUSHING = 1
CONTAINED = 2

# Tag states as the tracker encodes them
FREE = 0
WAITING = 1
COMPLETE = 2
FAILED = 3
STREAMING = 4
QUARANTINED = 5
RETRY = 6

IRQ_EVENT = 5


def make_rng(seed):
    return random.Random(seed)


class ModelError(AssertionError):
    pass


class ErrorLogModel:
    """What the register block must hold after a sequence of occurrences and accesses."""

    def __init__(self):
        self.status = 0
        self.mask = 0
        self.severity = list(SEVERITY_RESET)
        self.irq_enable = 0
        self.first = None
        self.logged = (0, 0)
        self.counts = [0] * KINDS
        self.fatal_msg = True
        self.nonfatal_msg = False
        self.state_irq = False
        self.credit_stall = 0x10_0000
        self.contain_count = 0
        self.late_dropped = 0

    def starts_containment(self, kind):
        if kind == MSG_ERR_COR:
            return False
        if kind == MSG_ERR_NONFATAL:
            return self.nonfatal_msg
        if kind == MSG_ERR_FATAL:
            return self.fatal_msg
        return self.severity[kind] >= 2

    def occur(self, reports):
        """One cycle of reports, a list of (source, kind bits, header). Returns the trigger."""
        any_bits = 0
        for _, bits, _ in reports:
            any_bits |= bits
        for kind in range(KINDS):
            count = sum((bits >> kind) & 1 for _, bits, _ in reports)
            self.counts[kind] = min(self.counts[kind] + count, MASK32)
        unmasked = any_bits & ~self.mask
        self.status |= unmasked
        if unmasked and self.first is None:
            for source, bits, header in sorted(reports, key=lambda item: item[0]):
                own = bits & ~self.mask
                if own:
                    kind = (own & -own).bit_length() - 1
                    self.first = (kind, header)
                    self.logged = self.first
                    break
        return any(self.starts_containment(kind) for kind in range(KINDS) if unmasked >> kind & 1)

    def events(self, reports):
        """Kinds whose IRQ_EVENT record the reports make pending."""
        any_bits = 0
        for _, bits, _ in reports:
            any_bits |= bits
        return any_bits & ~self.mask & self.irq_enable

    def write(self, offset, value):
        if offset == ERR_STATUS:
            self.status &= ~value
        elif offset == ERR_MASK:
            self.mask = value & ((1 << KINDS) - 1)
        elif offset == ERR_SEVERITY0:
            for kind in range(16):
                self.severity[kind] = (value >> (2 * kind)) & 3
        elif offset == ERR_SEVERITY1:
            self.severity[16] = value & 3
        elif offset == ERR_FIRST:
            if value >> 31 & 1:
                self.first = None
        elif offset == ERR_IRQ_ENABLE:
            self.irq_enable = value & ((1 << KINDS) - 1)
        elif offset == CONTAIN_CTRL:
            self.fatal_msg = bool(value & CTRL_FATAL_MSG)
            self.nonfatal_msg = bool(value & CTRL_NONFATAL_MSG)
            self.state_irq = bool(value & CTRL_STATE_IRQ)
        elif offset == CREDIT_STALL_REG:
            self.credit_stall = value & 0xFF_FFFF
        elif offset == CONTAIN_COUNT:
            self.contain_count = 0
        elif offset == LATE_DROPPED:
            self.late_dropped = 0
        elif offset >= ERR_COUNT and (offset - ERR_COUNT) // 4 < KINDS:
            self.counts[(offset - ERR_COUNT) // 4] = 0

    def read(self, offset, state=RUNNING, release_pending=False):
        """Expected word, or None for an offset that holds no register."""
        if offset == ERR_STATUS:
            return self.status
        if offset == ERR_MASK:
            return self.mask
        if offset == ERR_SEVERITY0:
            return sum(self.severity[kind] << (2 * kind) for kind in range(16))
        if offset == ERR_SEVERITY1:
            return self.severity[16]
        if offset == ERR_FIRST:
            # KIND and the header keep the last log after VALID is cleared
            return (0 if self.first is None else 1 << 31) | self.logged[0]
        if ERR_HEADER0 <= offset < ERR_HEADER0 + 16:
            header = self.logged[1]
            return (header >> (32 * ((offset - ERR_HEADER0) // 4))) & MASK32
        if offset == ERR_IRQ_ENABLE:
            return self.irq_enable
        if offset == CONTAIN_CTRL:
            return ((CTRL_RELEASE if release_pending else 0)
                    | (CTRL_FATAL_MSG if self.fatal_msg else 0)
                    | (CTRL_NONFATAL_MSG if self.nonfatal_msg else 0)
                    | (CTRL_STATE_IRQ if self.state_irq else 0))
        if offset == CONTAIN_STATUS:
            return state
        if offset == CREDIT_STALL_REG:
            return self.credit_stall
        if offset == CONTAIN_COUNT:
            return self.contain_count
        if offset == LATE_DROPPED:
            return self.late_dropped
        if offset >= ERR_COUNT and offset % 4 == 0 and (offset - ERR_COUNT) // 4 < KINDS:
            return self.counts[(offset - ERR_COUNT) // 4]
        return None

    def readable_offsets(self):
        offsets = [ERR_STATUS, ERR_MASK, ERR_SEVERITY0, ERR_SEVERITY1, ERR_FIRST, ERR_IRQ_ENABLE,
                   CONTAIN_CTRL, CREDIT_STALL_REG, LATE_DROPPED]
        offsets += [ERR_HEADER0 + 4 * index for index in range(4)]
        offsets += [ERR_COUNT + 4 * kind for kind in range(KINDS)]
        return offsets


class PortStub:
    """Tag states of the port as the reassembly engine and the sequencer move them.

    A configuration read can wait out a CRS delay in RETRY, and a flush fails it there too.
    The read-modify-write stage holds one flush and one expiry, takes an event in at most every
    other cycle, alternates between the two when both wait, and writes the tag two cycles later,
    as the interface of the reassembly engine describes. A failed or complete tag is picked after
    a random delay and streams for a random number of beats. Expired tags are quarantined.
    """

    EVENT_TO_WRITE = 2

    def __init__(self, tags, rng):
        self.tags = tags
        self.rng = rng
        self.state = [FREE] * tags
        self.quarantine = [False] * tags
        self.timer = [0] * tags
        self.flush_held = None
        self.expire_held = None
        self.last_event = False
        self.expire_turn = True
        self.writes = []
        self.cycle = 0
        self.flushed_at = {}
        self.left_waiting_at = {}
        self.stale_flushes = 0
        # Knobs
        self.expire_rate = 0.0
        self.complete_rate = 0.0
        self.crs_rate = 0.0
        self.issue_rate = 0.0
        self.pick_rate = 0.3
        self.hold_streaming = False
        self.packet_rate = 0.0
        self.packet_left = 0

    def flush_ready(self):
        return self.flush_held is None

    def issue_candidates(self):
        return [tag for tag in range(self.tags) if self.state[tag] == FREE]

    def step(self, flush_taken_tag, issue_tag):
        """Advance one clock edge. flush_taken_tag is the flush handed over at this edge."""
        # Event slot of this cycle, which a received packet holds until its last beat
        event = None
        if self.packet_left:
            self.packet_left -= 1
        elif self.packet_rate and self.rng.random() < self.packet_rate:
            self.packet_left = self.rng.randint(4, 16)
        slot_free = not self.packet_left and not self.last_event
        if slot_free and (self.flush_held is not None or self.expire_held is not None):
            use_expire = self.expire_held is not None and (self.flush_held is None
                                                           or self.expire_turn)
            if use_expire:
                event = ("expire", self.expire_held)
                self.expire_held = None
            else:
                event = ("flush", self.flush_held)
                self.flush_held = None
            self.expire_turn = not use_expire
        self.last_event = event is not None
        if event is not None:
            self.writes.append((self.cycle + self.EVENT_TO_WRITE, event))

        # Writes of the check stage
        due = [item for item in self.writes if item[0] == self.cycle]
        self.writes = [item for item in self.writes if item[0] != self.cycle]
        for _, (kind, tag) in due:
            if self.state[tag] == WAITING or (kind == "flush" and self.state[tag] == RETRY):
                self.state[tag] = FAILED
                self.quarantine[tag] = kind == "expire"
                self.timer[tag] = self.rng.randint(1, 12)
                self.left_waiting_at[tag] = self.cycle
                if kind == "flush":
                    self.flushed_at[tag] = self.cycle
            elif kind == "flush":
                self.stale_flushes += 1

        # Completions, picks, stream ends and quarantine ends
        for tag in range(self.tags):
            state = self.state[tag]
            if state == WAITING and self.rng.random() < self.complete_rate:
                self.state[tag] = COMPLETE
                self.timer[tag] = self.rng.randint(1, 12)
                self.left_waiting_at[tag] = self.cycle
            elif state == WAITING and self.rng.random() < self.crs_rate:
                self.state[tag] = RETRY
                self.timer[tag] = self.rng.randint(50, 400)
            elif state == RETRY:
                self.timer[tag] -= 1
                if self.timer[tag] <= 0:
                    self.state[tag] = WAITING
            elif state in (COMPLETE, FAILED):
                if self.rng.random() < self.pick_rate:
                    self.state[tag] = STREAMING
                    self.timer[tag] = self.rng.randint(1, 8)
            elif state == STREAMING and not self.hold_streaming:
                self.timer[tag] -= 1
                if self.timer[tag] <= 0:
                    self.state[tag] = QUARANTINED if self.quarantine[tag] else FREE
                    self.timer[tag] = self.rng.randint(20, 200)
            elif state == QUARANTINED:
                self.timer[tag] -= 1
                if self.timer[tag] <= 0:
                    self.state[tag] = FREE

        # Expiries of waiting tags
        if self.expire_held is None and self.rng.random() < self.expire_rate:
            waiting = [tag for tag in range(self.tags) if self.state[tag] == WAITING]
            if waiting:
                self.expire_held = self.rng.choice(waiting)

        if flush_taken_tag is not None:
            assert self.flush_held is None
            self.flush_held = flush_taken_tag
        if issue_tag is not None:
            assert self.state[issue_tag] == FREE
            self.state[issue_tag] = WAITING
            self.quarantine[issue_tag] = False
        self.cycle += 1

    def packed_states(self):
        value = 0
        for tag, state in enumerate(self.state):
            value |= state << (3 * tag)
        return value

    def settled(self):
        return all(state in (FREE, QUARANTINED) for state in self.state)
