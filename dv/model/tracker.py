"""Tag and timeout tracker: which tags a port may hand out and when a waiting piece must fail."""

from .outbound import FMT_CFGRD0, FMT_CFGRD1
from .read_order import entry_floor

# Issue happens between the read's arrival at the port (its AR, or the end of its hold) and the
# TLP on the link, so bounds that depend on the issue cycle are taken from the arrival
# (earliest) and the transmit cycle (latest).
SLACK = 4

# A tag is freed when the piece's last beat enters the port's R output buffer, which holds up
# to three beats while R is held, so a tag can come back that many R beats early.
TAG_SLACK_BEATS = 3


def _drained(piece):
    if piece.state not in ("complete", "failed"):
        return False
    return len(piece.beats) - piece.beats_sent <= TAG_SLACK_BEATS


class TagTracker:
    def __init__(self, build, port, settings, errors):
        self.build = build
        self.port = port
        self.settings = settings
        self.errors = errors
        self.owner = {}
        self.reuse_after = {}
        self.pending = []
        self.cfg_open = None
        self.issued = 0
        self.reuse_hook = None
        self.hold_extra = 0

    def reset(self):
        self.owner.clear()
        self.reuse_after.clear()
        self.pending.clear()
        self.cfg_open = None
        self.hold_extra = 0

    def outstanding(self):
        return sum(1 for piece in self.owner.values() if piece.state not in ("retired",))

    def in_use(self, cycle, skip=None):
        """Tags that are certainly not free in this cycle, as TAG_LIMIT counts them: every
        piece not yet answered, and every quarantined tag before the earliest end of its
        quarantine. A piece whose last beats may sit in the R output buffer may have freed its
        tag already, and a void tag is freed at once, so neither counts. The tag that a new
        piece takes is left out with skip."""
        count = 0
        for tag, piece in self.owner.items():
            if tag == skip:
                continue
            if piece.state == "retired":
                reuse = self.reuse_after.get(tag)
                count += reuse is not None and cycle < reuse
            else:
                count += not _drained(piece)
        return count

    # Timeout window of a waiting piece
    def earliest_timeout(self, piece):
        ticks = piece.settings.timeout_ticks
        if ticks == 0:
            return None
        return entry_floor(piece.ar) + (ticks - 1) * piece.settings.tick_period(self.build)

    def window(self, piece):
        low = self.earliest_timeout(piece)
        if low is None:
            return None
        settings = piece.settings
        high = piece.tx_cycle + (settings.timeout_ticks + 1) * settings.tick_period(self.build) \
            + SLACK
        return low, high

    def quarantine_end(self, piece):
        settings = piece.settings
        ticks = settings.timeout_ticks
        period = settings.tick_period(self.build)
        return entry_floor(piece.ar) + (2 * ticks - 1) * period - SLACK

    def quarantine_latest(self, piece):
        settings = piece.settings
        period = settings.tick_period(self.build)
        return piece.tx_cycle + (2 * settings.timeout_ticks + 2) * period + SLACK

    def held_until(self):
        """Latest cycle at which a quarantined tag may still be held, including tags that the
        model never saw, whose latest end is kept in hold_extra."""
        latest = self.hold_extra
        for piece in self.owner.values():
            if piece.state == "retired" and getattr(piece, "quarantine", False):
                latest = max(latest, self.quarantine_latest(piece))
        return latest

    def issue(self, piece, tlp, cycle):
        """Check that the tag a piece went out with was free to hand out."""
        tag = tlp.tag
        limit_tags = self.build.tags if piece.settings.ten_bit_tags else min(self.build.tags, 256)
        if tag >= limit_tags:
            self.errors.append(f"port {self.port} cycle {cycle}: tag {tag} beyond the usable "
                               f"{limit_tags} tags")
        current = self.owner.get(tag)
        if current is not None and current.state != "retired" and not _drained(current) \
                and not (self.reuse_hook is not None and self.reuse_hook(current)):
            self.errors.append(f"port {self.port} cycle {cycle}: tag {tag} reused while its "
                               f"piece is {current.state}")
        reuse = self.reuse_after.get(tag)
        if reuse is not None and cycle < reuse:
            self.errors.append(f"port {self.port} cycle {cycle}: tag {tag} reused during "
                               f"quarantine (allowed from cycle {reuse})")
        limit = min(piece.settings.tag_limit, self.build.tags)
        if limit:
            live = self.in_use(cycle, skip=tag)
            if live + 1 > limit:
                self.errors.append(f"port {self.port} cycle {cycle}: {live + 1} tags "
                                   f"not free with tag_limit {limit}, quarantined tags "
                                   f"included")
        if tlp.fmt_type.value[1] in (FMT_CFGRD0 & 0x1F, FMT_CFGRD1 & 0x1F) and tlp.fmt == 0:
            if self.cfg_open is not None and self.cfg_open.state == "waiting":
                self.errors.append(f"port {self.port} cycle {cycle}: second configuration read "
                                   f"while one is outstanding")
            self.cfg_open = piece
        self.owner[tag] = piece
        self.reuse_after.pop(tag, None)
        piece.tag = tag
        piece.tx_cycle = cycle
        piece.state = "waiting"
        self.issued += 1

        # Answered already, timed out in the non-posted queue, so the tag is quarantined
        if piece.queue_timeout:
            self.retire(piece, cycle, True)

    def retire(self, piece, cycle, quarantine):
        if self.owner.get(piece.tag) is not piece:
            return
        piece.state = "retired"
        if quarantine:
            self.reuse_after[piece.tag] = self.quarantine_end(piece)

    def lookup(self, tag):
        return self.owner.get(tag)
