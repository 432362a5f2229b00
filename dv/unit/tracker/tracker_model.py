"""Reference model of the tag tracker and admission control, cycle by cycle."""

import random

FREE, WAITING, COMPLETE, FAILED, STREAMING, QUARANTINED = range(6)
STATE_NAMES = ["FREE", "WAITING", "COMPLETE", "FAILED", "STREAMING", "QUARANTINED"]
EVENT_EXPIRE = 0
EVENT_CRS_RETRY = 2

# Register-to-output delays the contract leaves open: a returned tag must be offered again
# within this many cycles, and the hand adds a few cycles of pipeline to its tick bound.
FREE_LIST_LATENCY = 4
HAND_SLACK = 4


class TagSet:
    """Set of tags with constant-time insert, remove and random pick."""

    def __init__(self):
        self.items = []
        self.where = {}

    def __len__(self):
        return len(self.items)

    def __contains__(self, tag):
        return tag in self.where

    def add(self, tag):
        if tag not in self.where:
            self.where[tag] = len(self.items)
            self.items.append(tag)

    def remove(self, tag):
        index = self.where.pop(tag)
        last = self.items.pop()
        if index < len(self.items):
            self.items[index] = last
            self.where[last] = index

    def pick(self, rng):
        return self.items[rng.randrange(len(self.items))]


class ModelError(AssertionError):
    pass


class TrackerModel:
    """Tag states, outstanding count, free-tag rules and timer bounds from the unit contract.

    The model tracks each tag's state from the owner writes it is given. The hand is internal
    to the tracker, so its QUARANTINED -> FREE moves are taken from the design's state output
    and checked against the quarantine window instead of predicted.
    """

    def __init__(self, tags):
        self.tags = tags
        self.reset(0)

    def reset(self, cycle):
        self.state = [FREE] * self.tags
        self.packed = 0
        self.by_state = [TagSet() for _ in range(6)]
        for tag in range(self.tags):
            self.by_state[FREE].add(tag)
        self.entry = [None] * self.tags
        self.issued_at = [None] * self.tags
        self.quarantined_at = [None] * self.tags
        self.expired = [False] * self.tags
        self.left_waiting_at = [None] * self.tags
        self.short_free = min(self.tags, 256)
        self.outstanding = 0
        self.returning = 0
        self.unexpired = {}
        self.cycle = cycle
        self.unavailable_cycles = 0
        self.expiries = []
        self.releases = []
        # Containment inputs of the cycle, and tags whose request the link can no longer answer
        self.contained = False
        self.link_lost = False
        self.void = [False] * self.tags
        self.void_at = [None] * self.tags
        self.void_releases = 0
        # Quarantined tags lent to pieces issued while contained
        self.lent = [False] * self.tags
        self.loans = 0

    # Run-time settings, as the register block would set them
    def configure(self, tag_limit, ten_bit, timeout, prescaler):
        self.tag_limit = tag_limit
        self.ten_bit = ten_bit
        self.timeout = timeout
        self.period = max(prescaler, 2 * self.tags)

    def limit(self):
        if self.tag_limit == 0 or self.tag_limit > self.tags:
            return self.tags
        return self.tag_limit

    def _set(self, tag, new):
        old = self.state[tag]
        self.by_state[old].remove(tag)
        self.by_state[new].add(tag)
        self.state[tag] = new
        self.packed ^= (old ^ new) << (3 * tag)
        if tag < 256:
            self.short_free += (new == FREE) - (old == FREE)
        if old == WAITING:
            self.unexpired.pop(tag, None)
            self.left_waiting_at[tag] = self.cycle
        if new == WAITING:
            self.left_waiting_at[tag] = None

    # Owner writes applied at one clock edge
    def apply(self, issue, rmw, pick, retire, answer=None):
        # A retired tag reaches the free list, and leaves the outstanding count, one cycle after
        # its state turns FREE
        self.outstanding -= self.returning
        self.returning = 0
        writes = {}
        for owner, write in (("issue", issue), ("rmw", rmw), ("pick", pick), ("retire", retire),
                             ("answer", answer)):
            if write is not None:
                if write[0] in writes:
                    raise ModelError(f"stimulus wrote tag {write[0]} twice")
                writes[write[0]] = owner
        lent = False
        if issue is not None:
            tag, entry = issue
            lent = self.state[tag] == QUARANTINED and self.contained
            if self.state[tag] != FREE and not lent:
                raise ModelError(f"tag {tag} issued while {STATE_NAMES[self.state[tag]]}")
            self._set(tag, WAITING)
            self.entry[tag] = entry
            self.lent[tag] = lent
            if lent:
                # The loan keeps the issue cycle, and so the end, of the tag's quarantine, and
                # the piece never expires
                self.loans += 1
            else:
                self.issued_at[tag] = self.cycle
                self.expired[tag] = False
                self.unexpired[tag] = self.cycle
                self.outstanding += 1
        for write, allowed in (
            (rmw, ((WAITING,), (COMPLETE, FAILED))),
            (pick, ((COMPLETE, FAILED), (STREAMING,))),
            (retire, ((STREAMING,), (FREE, QUARANTINED))),
            (answer, ((COMPLETE, FAILED), (FREE, QUARANTINED))),
        ):
            if write is None:
                continue
            tag, new = write
            if self.state[tag] not in allowed[0] or new not in allowed[1]:
                raise ModelError(f"illegal write {STATE_NAMES[self.state[tag]]} -> "
                                 f"{STATE_NAMES[new]} on tag {tag}")
            if write is retire and self.void[tag]:
                new = FREE
            elif self.lent[tag] and (write is retire or write is answer and not self.void[tag]):
                new = QUARANTINED
            self._set(tag, new)
            # The answer of a configuration write takes the hand's slot of the free list, so it
            # leaves the outstanding count at once
            if new == FREE and write is answer:
                self.outstanding -= 1
            elif new == FREE:
                self.returning += 1
            if new == QUARANTINED:
                self.quarantined_at[tag] = self.cycle

        # Void flags: set at issue while contained, and on every tag while the link is lost
        issued = issue[0] if issue is not None else None
        if issued is not None and not lent:
            self.void[issued] = self.contained
            self.void_at[issued] = self.cycle if self.contained else None
        if self.link_lost:
            for tag in range(self.tags):
                if (tag != issued or lent) and not self.void[tag]:
                    self.void[tag] = True
                    self.void_at[tag] = self.cycle

    # Checks on the outputs seen after the edge
    def check_states(self, observed):
        if observed == self.packed:
            return []
        released = []
        difference = observed ^ self.packed
        while difference:
            low = (difference & -difference).bit_length() - 1
            tag = low // 3
            seen = (observed >> (3 * tag)) & 7
            if self.state[tag] == QUARANTINED and seen == FREE:
                if self.void[tag]:
                    self.void_releases += 1
                else:
                    self._check_release(tag)
                self._set(tag, FREE)
                self.outstanding -= 1
                released.append(tag)
            else:
                raise ModelError(f"cycle {self.cycle}: tag {tag} is {STATE_NAMES[seen] if seen < 6 else seen}, "
                                 f"model has {STATE_NAMES[self.state[tag]]}")
            difference &= ~(7 << (3 * tag))
        return released

    def _check_release(self, tag):
        # Released one timeout after the deadline: tick at issue + 2 * timeout
        elapsed = self.cycle - self.issued_at[tag]
        earliest = (2 * self.timeout - 1) * self.period
        if elapsed <= earliest:
            raise ModelError(f"cycle {self.cycle}: tag {tag} left quarantine {elapsed} cycles after "
                             f"issue, limit {earliest}")
        self.releases.append((tag, elapsed))

    def check_quarantine_late(self):
        bound = (2 * self.timeout + 1) * self.period + HAND_SLACK
        for tag in self.by_state[QUARANTINED].items:
            due = max(self.issued_at[tag] + bound, self.quarantined_at[tag] + self.period + HAND_SLACK)
            if self.void[tag]:
                due = max(self.quarantined_at[tag], self.void_at[tag]) + self.period + HAND_SLACK
            if self.cycle > due:
                raise ModelError(f"cycle {self.cycle}: tag {tag} still quarantined, due at {due}")

    def check_outstanding(self, observed):
        if observed != self.outstanding:
            raise ModelError(f"cycle {self.cycle}: outstanding {observed}, model {self.outstanding}")

    def available(self):
        if self.outstanding >= self.limit() and not self.contained:
            return False
        if self.ten_bit:
            return len(self.by_state[FREE]) > 0
        return self.short_free > 0

    def check_free(self, valid, tag):
        if valid and self.state[tag] == QUARANTINED and self.contained:
            self.unavailable_cycles = 0
        elif valid:
            if self.state[tag] != FREE:
                raise ModelError(f"cycle {self.cycle}: free tag {tag} is {STATE_NAMES[self.state[tag]]}")
            if self.outstanding >= self.limit() and not self.contained:
                raise ModelError(f"cycle {self.cycle}: tag offered at limit {self.limit()}")
            if tag >= 256 and not self.ten_bit:
                raise ModelError(f"cycle {self.cycle}: 10-bit tag {tag} offered while disabled")
            self.unavailable_cycles = 0
        elif self.available():
            self.unavailable_cycles += 1
            if self.unavailable_cycles > FREE_LIST_LATENCY:
                raise ModelError(f"cycle {self.cycle}: free tags exist but none offered for "
                                 f"{self.unavailable_cycles} cycles")
        else:
            self.unavailable_cycles = 0

    def check_expiry(self, tag):
        """A new expiry was offered for tag in this cycle."""
        if self.issued_at[tag] is None or self.state[tag] == FREE:
            raise ModelError(f"cycle {self.cycle}: expiry for free tag {tag}")
        if self.lent[tag] and self.state[tag] == WAITING:
            raise ModelError(f"cycle {self.cycle}: expiry for lent tag {tag}")
        if self.expired[tag]:
            raise ModelError(f"cycle {self.cycle}: second expiry for tag {tag}")
        left = self.left_waiting_at[tag]
        if left is not None and self.cycle - left > HAND_SLACK:
            raise ModelError(f"cycle {self.cycle}: expiry for tag {tag}, which stopped waiting "
                             f"at cycle {left}")
        elapsed = self.cycle - self.issued_at[tag]
        low = (self.timeout - 1) * self.period
        high = (self.timeout + 1) * self.period + HAND_SLACK
        if not low < elapsed <= high:
            raise ModelError(f"cycle {self.cycle}: tag {tag} expired {elapsed} cycles after issue, "
                             f"window ({low}, {high}]")
        self.expired[tag] = True
        self.unexpired.pop(tag, None)
        self.expiries.append((tag, elapsed))

    def check_expiry_late(self):
        high = (self.timeout + 1) * self.period + HAND_SLACK
        for tag, issued in self.unexpired.items():
            if self.cycle - issued > high:
                raise ModelError(f"cycle {self.cycle}: tag {tag} waiting {self.cycle - issued} "
                                 f"cycles without expiry")
            break


class AdmissionModel:
    """Reserved cell count; a release reaches the count one cycle after it is reported."""

    def __init__(self, cells):
        self.cells = cells
        self.reset()

    def reset(self):
        self.reserved = 0
        self.pending_release = 0
        self.taken = 0
        self.released = 0

    def grant(self, valid, cells):
        return bool(valid) and self.reserved + cells <= self.cells

    def apply(self, take_cells, release_cells):
        self.reserved += take_cells - self.pending_release
        self.pending_release = release_cells
        self.taken += take_cells
        self.released += release_cells
        if not 0 <= self.reserved <= self.cells:
            raise ModelError(f"reserved {self.reserved} outside 0..{self.cells}")

    def outstanding(self):
        return self.taken - self.released


def make_rng(seed):
    return random.Random(seed)
