"""Port error and containment block: error kinds, records, counts and the header log."""

from dataclasses import dataclass

ERROR_BLOCK_BASE = 0x3000
ERROR_BLOCK_STRIDE = 0x100

ERR_STATUS = 0x00
ERR_MASK = 0x04
ERR_SEVERITY0 = 0x08
ERR_SEVERITY1 = 0x0C
ERR_FIRST = 0x10
ERR_HEADER0 = 0x14
ERR_IRQ_ENABLE = 0x24
CONTAIN_CTRL = 0x30
CONTAIN_STATUS = 0x34
CREDIT_STALL = 0x38
CONTAIN_COUNT = 0x3C
LATE_DROPPED = 0x40
ERR_COUNT_BASE = 0x80

CONTAIN_TRIGGER = 1 << 0
CONTAIN_RELEASE = 1 << 1
CONTAIN_FATAL_MSG = 1 << 2
CONTAIN_NONFATAL_MSG = 1 << 3
CONTAIN_STATE_IRQ = 1 << 4
ERR_FIRST_VALID = 1 << 31

STATE_RUNNING = 0
STATE_FLUSHING = 1
STATE_CONTAINED = 2

SEVERITY_CORRECTABLE = 0
SEVERITY_NONFATAL = 1
SEVERITY_FATAL = 2

MASK32 = 0xFFFF_FFFF


@dataclass(frozen=True)
class ErrorKind:
    code: int
    name: str
    severity: int
    has_header: bool


# Kinds in register bit order, with their reset severity. has_header is the model's reading of
# "zero where the kind has no TLP".
ERROR_KINDS = (
    ErrorKind(0, "MALFORMED_TLP", SEVERITY_NONFATAL, True),
    ErrorKind(1, "UNEXPECTED_CPL", SEVERITY_NONFATAL, True),
    ErrorKind(2, "POISONED_CPL", SEVERITY_NONFATAL, True),
    ErrorKind(3, "POISONED_REQ", SEVERITY_NONFATAL, True),
    ErrorKind(4, "UR_CPL", SEVERITY_NONFATAL, True),
    ErrorKind(5, "CA_CPL", SEVERITY_NONFATAL, True),
    ErrorKind(6, "CRS_CPL", SEVERITY_NONFATAL, True),
    ErrorKind(7, "TIMEOUT", SEVERITY_NONFATAL, False),
    ErrorKind(8, "CPL_MISMATCH", SEVERITY_NONFATAL, True),
    ErrorKind(9, "RX_OVERFLOW", SEVERITY_FATAL, True),
    ErrorKind(10, "CREDIT_STALL", SEVERITY_FATAL, False),
    ErrorKind(11, "DMA_AXI_ERROR", SEVERITY_NONFATAL, False),
    ErrorKind(12, "LINK_DOWN", SEVERITY_FATAL, False),
    ErrorKind(13, "UNSUPPORTED_REQ", SEVERITY_NONFATAL, True),
    ErrorKind(14, "MSG_ERR_COR", SEVERITY_CORRECTABLE, True),
    ErrorKind(15, "MSG_ERR_NONFATAL", SEVERITY_NONFATAL, True),
    ErrorKind(16, "MSG_ERR_FATAL", SEVERITY_FATAL, True),
)
KIND = {kind.name: kind for kind in ERROR_KINDS}
KIND_COUNT = len(ERROR_KINDS)
KIND_MASK = (1 << KIND_COUNT) - 1
MESSAGE_KINDS = {"MSG_ERR_COR", "MSG_ERR_NONFATAL", "MSG_ERR_FATAL"}

# Port counters of the existing port block and the error kind each one also reports
COUNTER_KIND = {
    "timeout": "TIMEOUT",
    "unexpected": "UNEXPECTED_CPL",
    "byte_count": "CPL_MISMATCH",
    "lower_addr": "CPL_MISMATCH",
    "rcb": "CPL_MISMATCH",
    "payload": "CPL_MISMATCH",
    "poisoned": "POISONED_CPL",
    "ur": "UR_CPL",
    "ca": "CA_CPL",
    "rx_overflow": "RX_OVERFLOW",
}

# Occurrences closer together than this may be logged in either order, because the receive
# parser, the reassembly engine and the timer hand report through pipelines of their own.
FIRST_LOG_SKEW = 16


def severity_reset(word):
    value = 0
    kinds = ERROR_KINDS[:16] if word == 0 else ERROR_KINDS[16:]
    for index, kind in enumerate(kinds):
        value |= kind.severity << (2 * index)
    return value


def error_register(port, offset):
    return ERROR_BLOCK_BASE + ERROR_BLOCK_STRIDE * port + offset


def error_count_register(port, kind):
    code = KIND[kind].code if isinstance(kind, str) else kind
    return error_register(port, ERR_COUNT_BASE + 4 * code)


def header_words(header):
    return [(header >> (32 * index)) & MASK32 for index in range(4)]


def _strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


@dataclass
class Occurrence:
    cycle: int
    kind: ErrorKind
    header: int
    masked: bool


class PortErrorBlock:
    """Registers of one port's error and containment block as software sees them."""

    MAPPED = (ERR_STATUS, ERR_MASK, ERR_SEVERITY0, ERR_SEVERITY1, ERR_FIRST, ERR_HEADER0,
              ERR_HEADER0 + 4, ERR_HEADER0 + 8, ERR_HEADER0 + 12, ERR_IRQ_ENABLE, CONTAIN_CTRL,
              CONTAIN_STATUS, CREDIT_STALL, CONTAIN_COUNT, LATE_DROPPED)

    def __init__(self, port, now=lambda: 0):
        self.port = port
        self.now = now
        self.reset()

    def reset(self):
        self.status = 0
        self.mask = 0
        self.severity = [severity_reset(0), severity_reset(1)]
        self.irq_enable = 0
        self.fatal_msg = True
        self.nonfatal_msg = False
        self.release_pending = False
        self.credit_stall = 0x10_0000
        self.contain_count = 0
        self.late_dropped = 0
        self.late_uncertain = 0
        self.counts = [0] * KIND_COUNT
        self.count_uncertain = [0] * KIND_COUNT
        self.log_choices = []
        self.log_valid = False
        self.log_start = 0
        self.log_pinned = False
        self.state_irq = False
        self.occurrences = []
        self.irq_expected = []
        self.state = STATE_RUNNING
        self.state_uncertain = False
        self.severity_writes = []

    # Severity of a kind as programmed now
    def severity_of(self, kind):
        word = self.severity[kind.code // 16]
        code = (word >> (2 * (kind.code % 16))) & 3
        return min(code, SEVERITY_FATAL)

    # The IRQ_EVENT record carries the two-bit field as programmed, so a kind set to 3 reports 3
    def severity_code(self, kind):
        word = self.severity[kind.code // 16]
        return (word >> (2 * (kind.code % 16))) & 3

    # Codes a kind's record may carry if it left between two cycles, because it carries the
    # severity of the moment it leaves
    def severity_codes_between(self, code, start, end):
        codes = set()
        for cycle, words in self.severity_writes:
            if start <= cycle <= end:
                codes.add((words[code // 16] >> (2 * (code % 16))) & 3)
        return codes

    def occur(self, name, cycle, header=0, uncertain=False):
        """Record one occurrence. Returns True when it starts containment."""
        kind = KIND[name]
        masked = bool(self.mask >> kind.code & 1)
        if uncertain:
            self.count_uncertain[kind.code] += 1
        else:
            self.counts[kind.code] = min(self.counts[kind.code] + 1, MASK32)
        if not kind.has_header:
            header = 0
        self.occurrences.append(Occurrence(cycle, kind, header, masked))
        if masked:
            return False
        self.status |= 1 << kind.code
        occurrence = self.occurrences[-1]
        if not self.log_valid:
            self.log_valid = True
            self.log_choices = [occurrence]
            self.log_start = cycle
            self.log_pinned = False
        elif not self.log_pinned and cycle <= self.log_start + FIRST_LOG_SKEW:
            self.log_choices.append(occurrence)
        if self.irq_enable >> kind.code & 1:
            self.irq_expected.append((cycle, kind.code, uncertain, self.severity_code(kind)))
        if name in MESSAGE_KINDS:
            return ((name == "MSG_ERR_FATAL" and self.fatal_msg)
                    or (name == "MSG_ERR_NONFATAL" and self.nonfatal_msg))
        return self.severity_of(kind) == SEVERITY_FATAL

    # First-error log: any unmasked occurrence within the skew of the first may be the one. KIND
    # and the header keep their values after VALID is cleared, until the next log.
    def first_choices(self):
        return list(self.log_choices)

    def settle_first(self, first_value, headers):
        """Pin the logged occurrence once software has read it back."""
        for item in self.log_choices:
            if (first_value & 0x1F) == item.kind.code and (
                    item.header is None or headers == header_words(item.header)):
                self.log_choices = [item]
                self.log_pinned = True
                return True
        return False

    # Register reads: a value, a set of accepted values, or None where the value is not known
    def read_value(self, offset, idle=False):
        if offset == ERR_STATUS:
            return self.status
        if offset == ERR_MASK:
            return self.mask
        if offset == ERR_SEVERITY0:
            return self.severity[0]
        if offset == ERR_SEVERITY1:
            return self.severity[1] & 3
        if offset == ERR_FIRST:
            if not self.log_choices:
                return 0
            valid = ERR_FIRST_VALID if self.log_valid else 0
            return {valid | item.kind.code for item in self.log_choices}
        if ERR_HEADER0 <= offset < ERR_HEADER0 + 16:
            word = (offset - ERR_HEADER0) // 4
            if not self.log_choices:
                return 0
            if any(item.header is None for item in self.log_choices):
                return None
            return {header_words(item.header)[word] for item in self.log_choices}
        if offset == ERR_IRQ_ENABLE:
            return self.irq_enable
        if offset == CONTAIN_CTRL:
            return ((CONTAIN_RELEASE if self.release_pending else 0)
                    | (CONTAIN_FATAL_MSG if self.fatal_msg else 0)
                    | (CONTAIN_NONFATAL_MSG if self.nonfatal_msg else 0)
                    | (CONTAIN_STATE_IRQ if self.state_irq else 0))
        if offset == CONTAIN_STATUS:
            if self.state_uncertain:
                return {STATE_FLUSHING, STATE_CONTAINED}
            return self.state
        if offset == CREDIT_STALL:
            return self.credit_stall
        if offset == CONTAIN_COUNT:
            return self.contain_count
        if offset == LATE_DROPPED:
            if self.late_uncertain:
                return set(range(self.late_dropped, self.late_dropped + self.late_uncertain + 1))
            return self.late_dropped
        if offset >= ERR_COUNT_BASE:
            code = (offset - ERR_COUNT_BASE) // 4
            low = self.counts[code]
            if self.count_uncertain[code]:
                return set(range(low, low + self.count_uncertain[code] + 1))
            return low
        return 0

    def write(self, offset, value, strobe):
        """Apply a write; returns "trigger", "release" or None for the containment model."""
        mask = _strobe_mask(strobe)
        value &= mask
        action = None
        if offset == ERR_STATUS:
            self.status &= ~(value & KIND_MASK)
        elif offset == ERR_MASK:
            self.mask = ((self.mask & ~mask) | value) & KIND_MASK
        elif offset == ERR_SEVERITY0:
            self.severity[0] = ((self.severity[0] & ~mask) | value) & MASK32
        elif offset == ERR_SEVERITY1:
            self.severity[1] = ((self.severity[1] & ~mask) | value) & 3
        if offset in (ERR_SEVERITY0, ERR_SEVERITY1):
            self.severity_writes.append((self.now(), list(self.severity)))
        elif offset == ERR_FIRST:
            if value & ERR_FIRST_VALID:
                self.log_valid = False
        elif offset == ERR_IRQ_ENABLE:
            self.irq_enable = ((self.irq_enable & ~mask) | value) & KIND_MASK
        elif offset == CONTAIN_CTRL:
            if mask & 0xFF:
                self.fatal_msg = bool(value & CONTAIN_FATAL_MSG)
                self.nonfatal_msg = bool(value & CONTAIN_NONFATAL_MSG)
                self.state_irq = bool(value & CONTAIN_STATE_IRQ)
                if value & CONTAIN_TRIGGER:
                    action = "trigger"
                elif value & CONTAIN_RELEASE:
                    action = "release"
        elif offset == CREDIT_STALL:
            self.credit_stall = ((self.credit_stall & ~mask) | value) & 0xFF_FFFF
        elif offset == CONTAIN_COUNT:
            self.contain_count = 0
        elif offset == LATE_DROPPED:
            self.late_dropped = 0
            self.late_uncertain = 0
        elif offset >= ERR_COUNT_BASE:
            code = (offset - ERR_COUNT_BASE) // 4
            self.counts[code] = 0
            self.count_uncertain[code] = 0
        return action

    def mapped(self, offset):
        return offset in self.MAPPED or (
            ERR_COUNT_BASE <= offset < ERR_COUNT_BASE + 4 * KIND_COUNT)

    def all_offsets(self):
        return list(self.MAPPED) + [ERR_COUNT_BASE + 4 * code for code in range(KIND_COUNT)]
