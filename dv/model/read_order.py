"""Order in which a port's read pieces may leave, and which piece each request TLP belongs to."""

import math

ID_LOW_BITS = 8

# The window of a released read opens this many cycles before the RLAST that ends its hold.
# Reads of other IDs accepted on AR before that reach the port ahead of it.
RELEASE_EARLY = 1

# A decoded read reaches the read queue this many cycles after its AR, and a read released by
# an RLAST can move in the cycle after it at the earliest
DECODE_CYCLES = 3

# The read queue checks one held ID per cycle in rotation, and at most 32 reads wait, so a
# released read moves within one round of the cycle its check can first pass, and one more
# round for each read of its ID released ahead of it.
ROTATION_CYCLES = 32

# Per-tag state that moves with a request TLP when two pieces with one header trade TLPs
TLP_FIELDS = ("tag", "tx_cycle", "state", "remaining", "expected_la", "next_addr", "data",
              "poisoned", "outcome", "fail_reason", "final_rx_cycle", "ambiguous", "slot",
              "entered")
TLP_EXTRAS = ("quarantine", "requests", "crs_cycle")


def entry_floor(ar):
    """Earliest cycle at which a read can have reached its port: its AR, or the end of its
    hold for a read that the per-ID target rule held."""
    return ar.hold_end if ar.hold_end >= 0 else ar.cycle


def waited(ar):
    """Whether the per-ID target rule may have held the read in the front end's queue."""
    return ar.hold_open or ar.hold_late >= 0


def arrival(ar):
    """Window in which the read joined its port's list, in AR cycles of the reads that were
    never held: one accepted before `early` is ahead of it, and one accepted after `late` is
    behind it. A read held for certain joins no earlier than the first RLAST that may end its
    hold allows, and never ahead of a read accepted before it. Any read the rule may have held
    joins within the rotation rounds after the RLAST that ends its hold for certain, or after
    it reached the queue where that came later."""
    if not waited(ar):
        early = late = ar.cycle
    else:
        early = max(ar.cycle, ar.hold_end - RELEASE_EARLY) if ar.hold_end >= 0 else ar.cycle
        late = math.inf
        if ar.hold_late >= 0:
            late = max(ar.hold_late - DECODE_CYCLES, ar.cycle) \
                + ROTATION_CYCLES * (ar.hold_rank + 1)
    return early, late


def same_header(piece, other):
    if (piece.fmt_type, piece.length, piece.first_be, piece.last_be) != (
            other.fmt_type, other.length, other.first_be, other.last_be):
        return False
    if piece.kind in ("cfg0", "cfg1"):
        return _config_target(piece) == _config_target(other)
    return piece.address == other.address


def matches(piece, tlp):
    fmt_type = (tlp.fmt << 5) | tlp.type
    if (fmt_type != piece.fmt_type or tlp.length != piece.length
            or tlp.first_be != piece.first_be or tlp.last_be != piece.last_be):
        return False
    if piece.kind in ("cfg0", "cfg1"):
        return (int(tlp.completer_id), tlp.address) == _config_target(piece)
    return tlp.address == piece.address


def _config_target(piece):
    target = piece.target
    completer = (target.bus << 8) | (target.device << 3) | target.function
    return completer, target.register & 0xFFC


def _estimate(piece):
    return entry_floor(piece.ar), piece.ar.serial, piece.index


def _history(ar):
    text = f"AR in cycle {ar.cycle}"
    if ar.behind_release:
        text += f" behind reads of its ID released in cycle {ar.hold_late}"
    elif ar.hold_end >= 0 and ar.hold_late == ar.hold_end:
        text += f" held until cycle {ar.hold_end}"
    elif waited(ar):
        early = ar.hold_end if ar.hold_end >= 0 else ar.cycle
        late = ar.hold_late if ar.hold_late >= 0 else "still open"
        text += f" held until a cycle from {early} to {late}"
    return text


def _skippable(piece):
    """A piece that containment may have dropped before it was sent."""
    return getattr(piece, "maybe_unsent", False)


def insert_in_order(expected, piece):
    """Put a piece back into a port's list of unsent pieces in AR order."""
    for position, other in enumerate(expected):
        if (other.ar.serial, other.index) > (piece.ar.serial, piece.index):
            expected.insert(position, piece)
            return
    expected.append(piece)


class RequestOrder:
    """Pairs the request TLPs of one port with its pieces.

    A TLP may belong only to a piece that no unsent piece must precede. Where identical TLPs
    of two IDs leave in a free order, the TLP goes to the likelier piece and both become
    twins, which may trade TLPs later (tag, completions and all) as long as every order rule
    still holds. Each piece records the first TLP at which it was allowed (candidate_from)
    and the first TLP that had to follow it (must_precede), and a trade moves a piece only
    to a TLP between the two."""

    def __init__(self, port, id_bits):
        self.port = port
        self.id_mask = (1 << min(id_bits, ID_LOW_BITS)) - 1
        self.sent = 0
        self.twins = []
        self.answered = []
        self.ambiguous = 0
        self.traded = 0

    def reset(self):
        self.sent = 0
        self.twins.clear()
        self.answered.clear()

    def key(self, piece):
        return piece.ar.id & self.id_mask

    def before(self, earlier, later):
        """True when `earlier` must leave the port ahead of `later`."""
        if self.key(earlier) == self.key(later):
            return (earlier.ar.serial, earlier.index) < (later.ar.serial, later.index)
        if not waited(earlier.ar) and not waited(later.ar):
            return earlier.ar.serial < later.ar.serial
        return arrival(earlier.ar)[1] < arrival(later.ar)[0]

    # Pieces that may leave next
    def _scan(self):
        """The leading unsent pieces of each ID, and for each ID the first one that pieces of
        other IDs must not pass."""
        leading = []
        firm = {}
        closed = set()
        for piece in self.port.expected:
            key = self.key(piece)
            if key in closed:
                continue
            if piece.ar.held:
                closed.add(key)
                continue
            leading.append(piece)
            if not _skippable(piece):
                firm[key] = piece
                closed.add(key)
        return leading, firm

    def _candidates(self, leading, firm):
        """The leading pieces that no firm piece of another ID must precede. Two smallest
        values are kept so that a piece's own ID can be left out."""
        oldest = sorted((piece.ar.serial, key) for key, piece in firm.items()
                        if not waited(piece.ar))[:2]
        soonest = sorted((arrival(piece.ar)[1], key) for key, piece in firm.items())[:2]
        allowed = []
        for piece in leading:
            key = self.key(piece)
            serial = next((value for value, other in oldest if other != key), math.inf)
            end = next((value for value, other in soonest if other != key), math.inf)
            if not waited(piece.ar) and serial < piece.ar.serial:
                continue
            if end < arrival(piece.ar)[0]:
                continue
            allowed.append(piece)
        return allowed

    def _blockers(self, piece):
        """Unsent pieces that must leave ahead of `piece`."""
        _, firm = self._scan()
        ahead = [other for other in self.port.expected if other is not piece
                 and self.key(other) == self.key(piece) and not _skippable(other)
                 and self.before(other, piece)]
        return ahead + [other for key, other in firm.items()
                        if key != self.key(piece) and self.before(other, piece)]

    # Pairing a TLP
    def take(self, tlp):
        """The piece a request TLP belongs to, and the problems found with its order.

        Returns the piece, a list of problems, and whether the leading pieces of two or more
        IDs matched the TLP (whether or not the order allowed each of them next)."""
        self.sent += 1
        leading, firm = self._scan()
        allowed = self._candidates(leading, firm)
        for piece in allowed:
            if piece.candidate_from is None:
                piece.candidate_from = self.sent
        matching = [piece for piece in allowed if matches(piece, tlp)]
        if not matching:
            piece = self._unblock(tlp)
            if piece is not None:
                matching = [piece]
        problems = []
        if matching:
            piece = min(matching, key=_estimate)
            entered = min(entry_floor(other.ar) for other in matching)
            if len(matching) > 1:
                for other in matching:
                    other.twin = True
        else:
            piece, problems = self._unmatched(tlp, allowed, leading)
            entered = entry_floor(piece.ar)
        if len(matching) > 1:
            self.ambiguous += 1
        self._bind(piece, entered)
        shared = len({self.key(other) for other in leading if matches(other, tlp)}) > 1
        return piece, problems, shared

    def _unmatched(self, tlp, allowed, leading):
        held = next((piece for piece in self.port.expected
                     if piece.ar.held and matches(piece, tlp)
                     and not any(self.key(other) == self.key(piece) and other.ar.held
                                 and (other.ar.serial, other.index)
                                 < (piece.ar.serial, piece.index)
                                 for other in self.port.expected)), None)
        if held is not None:
            fallback = min(allowed, key=_estimate) if allowed else self.port.expected[0]
            return fallback, [f"matches AR {held.ar.serial} (id {held.ar.id:#x}), which the "
                              f"per-ID target rule still holds"]
        passing = next((piece for piece in leading if matches(piece, tlp)), None)
        if passing is not None:
            blockers = self._blockers(passing)
            if not blockers:
                return passing, []
            first = min(blockers, key=_estimate)
            return passing, [f"left ahead of AR {first.ar.serial} (id {first.ar.id:#x} addr "
                             f"{first.ar.addr:#x}) piece {first.index}, which reached the "
                             f"port before it ({_history(first.ar)}, against "
                             f"{_history(passing.ar)})"]
        return (min(allowed, key=_estimate) if allowed else self.port.expected[0]), []

    def _bind(self, piece, entered):
        _remove(self.port.expected, piece)
        piece.slot = self.sent
        piece.entered = entered
        self.twins = [twin for twin in self.twins if twin.beats_sent == 0
                      and twin.state not in ("retired", "queued")]
        for twin in self.twins:
            if self.before(twin, piece) and twin.must_precede is None:
                twin.must_precede = self.sent
        if piece.twin:
            self.twins.append(piece)

    # Trades between twins
    def _may_take(self, piece, slot):
        if slot is None:
            return piece.must_precede is None
        return (piece.candidate_from is not None and piece.candidate_from <= slot
                and (piece.must_precede is None or slot < piece.must_precede))

    def can_trade(self, piece, other):
        if piece is other or not (piece.twin and other.twin) or not same_header(piece, other):
            return False
        if piece.beats_sent or other.beats_sent:
            return False
        mine = piece.slot if piece.state != "queued" else None
        theirs = other.slot if other.state != "queued" else None
        if mine is None and theirs is None:
            return False
        return self._may_take(piece, theirs) and self._may_take(other, mine)

    def trade(self, piece, other):
        """Swap the TLPs of two twins, one of which may be unsent."""
        tracker = self.port.tracker
        self.traded += 1
        was_sent = [piece.state != "queued", other.state != "queued"]
        _swap_fields(piece, other)
        for owner in (piece, other):
            if owner.state != "queued":
                tracker.owner[owner.tag] = owner
        if tracker.cfg_open is piece:
            tracker.cfg_open = other
        elif tracker.cfg_open is other:
            tracker.cfg_open = piece
        for owner, sent_before in zip((piece, other), was_sent):
            sent_now = owner.state != "queued"
            if sent_before and not sent_now:
                _remove(self.port.open, owner)
                insert_in_order(self.port.expected, owner)
            elif sent_now and not sent_before:
                _remove(self.port.expected, owner)
                self.port.open.append(owner)
        self.twins = [twin for twin in self.twins if twin.state != "queued"]
        for owner in (piece, other):
            if owner.state != "queued" and not _holds(self.twins, owner):
                self.twins.append(owner)

    def _unblock(self, tlp):
        """A TLP that matches no piece allowed next may belong to a piece held back only by
        unsent twins. Each of those takes the TLP of a sent twin instead, which then waits
        for a TLP of its own."""
        for piece in list(self.port.expected):
            if piece.ar.held or not matches(piece, tlp):
                continue
            blockers = self._blockers(piece)
            if not blockers:
                continue
            plan = []
            for blocker in blockers:
                partner = next((twin for twin in self.twins
                                if not _holds([sent for _, sent in plan], twin)
                                and not self.before(twin, piece)
                                and self.can_trade(blocker, twin)), None)
                if partner is None:
                    break
                plan.append((blocker, partner))
            else:
                for blocker, partner in plan:
                    self.trade(blocker, partner)
                return piece
        return None

    def settle_first_beat(self, piece, fits):
        """At the first R beat of a twin, trade TLPs with another twin if only that one's TLP
        explains the beat. Twins whose TLPs both explain it are kept as alternatives."""
        if not piece.twin:
            return
        partners = [other for other in self.twins + [other for other in self.port.expected
                                                     if other.twin]
                    if other.state != "queued" and self.can_trade(piece, other)]
        if fits(piece):
            piece.alternatives = [other for other in partners
                                  if _fits_with(piece, other, fits)]
            self.answered = [twin for twin in self.answered
                             if any(other.beats_sent == 0 for other in twin.alternatives)]
            if piece.alternatives:
                self.answered.append(piece)
            return
        for other in partners:
            if _fits_with(piece, other, fits):
                self.trade(piece, other)
                return

    def explain_reuse(self, current):
        """A tag handed out again while a twin still holds it in the model was freed by an
        answered twin whose R beats either TLP explained, so the two swap tags."""
        tracker = self.port.tracker
        for answered in self.answered:
            if not _holds(answered.alternatives, current) or current.beats_sent:
                continue
            if tracker.owner.get(answered.tag) is not answered or \
                    answered.tag in tracker.reuse_after:
                continue
            if not (self._may_take(current, answered.slot)
                    and self._may_take(answered, current.slot)):
                continue
            for name in ("tag", "tx_cycle", "slot", "entered"):
                first, second = getattr(answered, name), getattr(current, name)
                setattr(answered, name, second)
                setattr(current, name, first)
            tracker.owner[answered.tag] = answered
            tracker.owner[current.tag] = current
            answered.alternatives = []
            self.traded += 1
            return True
        return False


def _swap_fields(piece, other):
    for name in TLP_FIELDS:
        first, second = getattr(piece, name), getattr(other, name)
        setattr(piece, name, second)
        setattr(other, name, first)
    missing = object()
    for name in TLP_EXTRAS:
        first = getattr(piece, name, missing)
        second = getattr(other, name, missing)
        for target, value in ((piece, second), (other, first)):
            if value is missing:
                if hasattr(target, name):
                    delattr(target, name)
            else:
                setattr(target, name, value)


def _fits_with(piece, other, fits):
    """Whether the beat fits `piece` with the TLP and completions that `other` holds."""
    _swap_fields(piece, other)
    try:
        return fits(piece)
    finally:
        _swap_fields(piece, other)


def _holds(items, item):
    return any(other is item for other in items)


def _remove(items, item):
    for index, other in enumerate(items):
        if other is item:
            del items[index]
            return
