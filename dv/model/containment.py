"""Containment of a root port: triggers, answers to outstanding and new reads, and release."""

from dataclasses import dataclass, field

from .errors import (COUNTER_KIND, FIRST_LOG_SKEW, KIND, STATE_CONTAINED, STATE_FLUSHING,
                     STATE_RUNNING, PortErrorBlock)
from .frontend import RESP_OKAY, RESP_SLVERR
from .read_order import insert_in_order
from .reassembly import expected_beat
from .tracker import SLACK as TRACKER_SLACK

# Cycles from a trigger, or from a release, within which a read may still see the old state.
# A trigger reaches the front end, the sequencer and the receive parser through a few
# registered stages, so a read picked or accepted in this window may go either way.
GRACE = 16

# Extra cycles allowed on top of a read's timeout for its answer after a trigger
ANSWER_MARGIN = 64

# A release that the rule allows takes effect, and a finished flush shows in CONTAIN_STATUS,
# within one clean pass of the tag walk, 2 * tags + 16 cycles, plus this many for sampling
RELEASE_SLACK = 8

# Pieces the sequencer may have picked ahead of R while the host holds RREADY low
PICKED_AHEAD = 4

# With the switch off the model predicts no containment episode, for a block built without it.
CONTAINMENT_BUILT = True


def tlp_header(tlp):
    """Header as it sits on the sideband: DW i in bits 32*i+31 to 32*i."""
    raw = bytes(tlp.pack_header()).ljust(16, b"\0")
    return sum(int.from_bytes(raw[4 * index:4 * index + 4], "big") << (32 * index)
               for index in range(4))


@dataclass
class Episode:
    port: int
    trigger: int
    cause: str
    release_request: int = -1
    release: int = -1
    affected: list = field(default_factory=list)
    queued: list = field(default_factory=list)
    handed: list = field(default_factory=list)
    affected_writes: list = field(default_factory=list)
    answers: list = field(default_factory=list)
    last_answer: int = -1
    flagged: bool = False
    error_seen: bool = False
    picked_data: int = 0
    release_uncertain: bool = False
    flushed: list = field(default_factory=list)
    untagged: list = field(default_factory=list)
    link_dropped: bool = False

    def active_at(self, cycle):
        return self.trigger <= cycle and (self.release < 0 or cycle < self.release)


def _inside(episode, cycle):
    """Whether the front end saw the port's containment active at an AR for certain."""
    return episode.trigger + GRACE < cycle and (
        episode.release < 0 or cycle < episode.release - GRACE)


def _sent_after_release(piece, episode):
    return episode.release >= 0 and piece.tx_cycle >= episode.release


def _error_form(piece, index, beat_bytes, resp, data):
    """A contained answer is all-ones data with SLVERR, or with OKAY where the port's
    ERROR_ALL_ONES is set."""
    settings = piece.settings
    all_ones = settings is not None and settings.error_all_ones
    if resp != (RESP_OKAY if all_ones else RESP_SLVERR):
        return False
    saved = piece.outcome
    piece.outcome = "error"
    _, lanes = expected_beat(piece, index, beat_bytes)
    piece.outcome = saved
    return all(((data >> (8 * lane)) & 0xFF) == 0xFF for lane in lanes)


class ContainmentModel:
    def __init__(self, model):
        self.model = model
        self.build = model.build
        self.blocks = [PortErrorBlock(port, lambda: self.now())
                       for port in range(self.build.ports)]
        self.episodes = [[] for _ in range(self.build.ports)]
        self.dma_outstanding = [0] * self.build.ports
        self.dma_idle_since = [0] * self.build.ports
        self.dma_offered = {"ar": False, "aw": False}
        self.dma_held_until = -1
        self.disable_seen = [False] * self.build.ports
        self.irq_records = []
        self.now = lambda: 0
        self.listeners = []
        self.irq_expected = []
        self.ur_expected = []
        self.checked_record_kinds = {2, 3, 4, 5}
        self.posted_sink = None
        self.accept_completions = False
        self.local_answers = 0
        self.built = CONTAINMENT_BUILT
        self.r_stall_start = None
        self.last_stall_start = None
        self.first_beats_after_stall = 0
        self.previous_r_cycle = -2
        self.r_busy_since = 0

    def observe_r(self, valid, ready, cycle):
        """R held by the host: pieces picked before a trigger may leave long after it."""
        if valid and not ready:
            if self.r_stall_start is None:
                self.r_stall_start = cycle
        elif self.r_stall_start is not None:
            self.last_stall_start = self.r_stall_start
            self.first_beats_after_stall = 0
            self.r_stall_start = None

    def reset(self):
        for block in self.blocks:
            block.reset()
        self.episodes = [[] for _ in range(self.build.ports)]
        self.dma_outstanding = [0] * self.build.ports
        self.dma_idle_since = [0] * self.build.ports
        self.dma_offered = {"ar": False, "aw": False}
        self.dma_held_until = -1
        self.disable_seen = [False] * self.build.ports
        self.irq_expected = []
        self.ur_expected = []
        self.local_answers = 0

    def error(self, text):
        self.model.error(text)

    # Episodes
    def current(self, port):
        episodes = self.episodes[port]
        if episodes and episodes[-1].release < 0:
            return episodes[-1]
        return None

    def contained_at(self, port, cycle):
        return any(episode.active_at(cycle) for episode in self.episodes[port])

    def trigger(self, port, cycle, cause):
        """Start containment unless the port already is flushing or contained."""
        if self.current(port) is not None or not self.built:
            return None
        episode = Episode(port, cycle, cause)
        self.episodes[port].append(episode)
        block = self.blocks[port]
        block.contain_count = min(block.contain_count + 1, 0xFFFF_FFFF)
        port_model = self.model.port_models[port]
        for piece in list(port_model.expected):
            piece.maybe_unsent = True
        # A read that waits in the front end's queue under the per-ID target rule is not the
        # port's yet. The port gets it only when its hold ends, contained or running. A read
        # that the rule may hold counts as waiting, so the release does not wait for it.
        for queue in self.model.by_id.values():
            for piece in queue:
                if piece.port == port and piece.kind != "local" \
                        and piece.beats_sent < len(piece.beats):
                    if piece.ar.hold_open:
                        episode.queued.append(piece)
                    else:
                        episode.affected.append(piece)
        episode.affected_writes = [burst for burst in self.model.writes.bursts
                                   if burst.port == port and burst.kind != "local"
                                   and burst.b_cycle < 0]
        for listener in self.listeners:
            listener(port, cycle, cause)
        return episode

    def request_release(self, port, cycle):
        """RELEASE is taken only while the port is flushing or contained, so a write that lands
        before the trigger has reached the port is ignored like one written while running. In
        the grace window after the trigger either may happen."""
        episode = self.current(port)
        if episode is None:
            return
        if not self.disable_seen[port]:
            if cycle > episode.trigger + GRACE:
                return
            episode.release_uncertain = True
        if episode.release_request < 0:
            episode.release_request = cycle
        self.blocks[port].release_pending = True

    def flush_done(self, port, cycle):
        """Every read the port held at the trigger or took while contained is answered. A
        read handed over within the grace window may still be in flight to the port. A piece
        that finds no free tag while the port is contained borrows a quarantined one, so a
        read without a tag holds the flush like any other."""
        episode = self.current(port)
        if episode is None:
            return True
        handed = [piece for piece in episode.handed
                  if piece.ar.hold_late < cycle - GRACE]
        pending = [piece for piece in episode.affected + handed
                   if piece.beats_sent < len(piece.beats) or piece.answered_cycle > cycle]
        return not pending

    def flushed_held(self, port):
        """TAGS_OUT of an idle port while flushed tags may still be quarantined, which they are
        while the link has stayed up since the trigger."""
        episode = self.current(port)
        if episode is None or episode.link_dropped:
            return 0
        tracker = self.model.port_models[port].tracker
        cycle = self.now()
        held = [piece for piece in episode.flushed if tracker.owner.get(piece.tag) is piece]
        low = sum(1 for piece in held if cycle < tracker.quarantine_end(piece))
        high = sum(1 for piece in held if cycle < tracker.quarantine_latest(piece))
        if cycle < self._untagged_latest(episode):
            high += len(episode.untagged)
        return set(range(low, high + 1)) if high else 0

    def _untagged_latest(self, episode):
        """A flushed piece whose MRd the model never saw may still have taken a tag before
        the trigger and lost its MRd in the non-posted queue. Its tag is then quarantined,
        at the latest until two timeouts and two ticks after the trigger."""
        if not episode.untagged:
            return 0
        settings = self.model.ports[episode.port]
        period = settings.tick_period(self.build)
        return episode.trigger + (2 * settings.timeout_ticks + 2) * period + TRACKER_SLACK

    def on_hold_end(self, ar, cycle):
        """A read leaves the front end's queue. While its port is flushing or contained the
        port takes it and answers it with errors."""
        for episode in self.episodes[ar.target_key] if isinstance(ar.target_key, int) else []:
            if episode.release >= 0:
                continue
            for piece in episode.queued:
                if piece.ar is ar:
                    episode.handed.append(piece)

    def walk_limit(self):
        return 2 * self.build.tags + 16 + RELEASE_SLACK

    def release_allowed(self, port, cycle):
        episode = self.current(port)
        return (episode is not None and episode.release_request >= 0
                and self.flush_done(port, cycle) and self.dma_outstanding[port] == 0)

    # link_disable_o as sampled every cycle
    def observe_disable(self, port, value, cycle, credits=None):
        """credits is the port's CreditLedger, whose advertisement can hold the link down
        without containment."""
        episode = self.current(port)
        if episode is not None and not self.model.registers.link_up[port]:
            episode.link_dropped = True
        was = self.disable_seen[port]
        self.disable_seen[port] = bool(value)
        if episode is None and credits is not None:
            self._credit_hold(port, value, cycle, credits)
            return
        if value and not was:
            if episode is None:
                self.error(f"port {port} cycle {cycle}: link_disable_o raised without a "
                           f"containment trigger")
            elif cycle > episode.trigger + GRACE and not episode.flagged:
                self.error(f"port {port} cycle {cycle}: link_disable_o raised "
                           f"{cycle - episode.trigger} cycles after the trigger")
            return
        if not value and was:
            if episode is None:
                return
            if not self.release_allowed(port, cycle):
                self.error(f"port {port} cycle {cycle}: released before the release rule "
                           f"allows (release written: {episode.release_request >= 0}, flush "
                           f"done: {self.flush_done(port, cycle)}, DMA outstanding: "
                           f"{self.dma_outstanding[port]})")
            self._released(port, episode, cycle)
            return
        if episode is None or episode.flagged:
            return
        if not value and cycle > episode.trigger + GRACE:
            episode.flagged = True
            self.error(f"port {port} cycle {cycle}: link_disable_o still low "
                       f"{cycle - episode.trigger} cycles after the trigger ({episode.cause})")
        elif value and self.release_allowed(port, cycle) and not episode.release_uncertain:
            since = max(episode.release_request, episode.last_answer, episode.trigger,
                        self.dma_idle_since[port], self.dma_held_until)
            if cycle > since + self.walk_limit():
                episode.flagged = True
                self.error(f"port {port} cycle {cycle}: release written at "
                           f"{episode.release_request} and allowed, but not taken after "
                           f"{cycle - since} cycles")

    def _credit_hold(self, port, value, cycle, credits):
        """A running port may hold link_disable_o high from the cycle after one in which the
        held credits could be above a hold limit, with the link down. One more cycle is
        allowed, for a hold that follows a fall of link_up_i a cycle late."""
        allowed = credits.observe_hold(cycle)
        recent = (credits.hold_previous, allowed)
        credits.hold_previous = allowed
        if not value or any(recent):
            credits.hold_flagged = False
            return
        if not credits.hold_flagged:
            credits.hold_flagged = True
            self.error(f"port {port} cycle {cycle}: link_disable_o high without a containment "
                       f"trigger or a credit hold (held at most {credits.held_at_fall}, link "
                       f"up {credits.up})")

    def _released(self, port, episode, cycle):
        episode.release = cycle
        self.blocks[port].release_pending = False
        self._drop_discarded_writes(port, episode)
        port_model = self.model.port_models[port]

        # Reads accepted within the grace window before the release were taken as local
        # answers when their AR came in, because the release was not known yet. The front end
        # may have seen the port running, so they go back to the port's list and either
        # answer is accepted.
        for queue in self.model.by_id.values():
            for piece in queue:
                if piece.port == port and getattr(piece, "contain_episode", None) is episode \
                        and getattr(piece, "contain_mode", None) == "error" \
                        and piece.beats_sent == 0 and piece.ar.cycle >= cycle - GRACE:
                    piece.contain_mode = None
                    insert_in_order(port_model.expected, piece)
                    self.model.widen_target(piece.ar, (port, "local"), cycle)

        for piece in port_model.expected:
            if piece.ar.cycle <= cycle + GRACE:
                piece.maybe_unsent = True

        # A link that stayed up can still deliver the completions of flushed tags, so each
        # such tag stays quarantined until its deadline plus one timeout period. Once the link
        # was down no earlier completion can arrive, and the timer hand frees every quarantined
        # tag within a tick, so a new piece may take any tag from the release on.
        if episode.link_dropped:
            port_model.tracker.reuse_after.clear()
        else:
            tracker = port_model.tracker
            for piece in episode.flushed:
                if tracker.owner.get(piece.tag) is piece:
                    piece.quarantine = True
                    tracker.reuse_after[piece.tag] = tracker.quarantine_end(piece)
            if episode.untagged:
                tracker.hold_extra = max(tracker.hold_extra, self._untagged_latest(episode))

        # Reads still in the front end's queue reach the running port and must be sent
        for piece in episode.queued:
            if piece.ar.held:
                piece.maybe_unsent = False

    def state(self, port, cycle):
        """Accepted values of CONTAIN_STATUS.STATE at this cycle."""
        episode = self.current(port)
        if episode is None:
            return {STATE_RUNNING}
        if cycle <= episode.trigger + 2:
            return {STATE_RUNNING, STATE_FLUSHING}
        settled = max(episode.last_answer, episode.trigger) + self.walk_limit()
        if self.flush_done(port, cycle) and cycle > settled:
            return {STATE_CONTAINED}
        return {STATE_FLUSHING, STATE_CONTAINED}

    # DMA master transactions per port, from the AXI monitor
    def observe_dma_request(self, channel, port, valid, ready, cycle):
        """AR or AW of the DMA master as sampled every cycle, with the port named by the ID
        (None for an ID beyond the build). A port cannot take back a request it has offered, so
        the request is outstanding from its first cycle of ARVALID or AWVALID until its RLAST
        or B, whether or not it has been accepted yet.

        While a channel is held, another port's request may wait behind the one on the bus,
        out of sight of the model. A release may then be held by it, so the time allowed for a
        release counts from the cycle after the channel moves again."""
        if valid and not self.dma_offered[channel] and port is not None:
            self.dma_issue(port)
        held = bool(valid and not ready)
        self.dma_offered[channel] = held
        if held:
            self.dma_held_until = cycle

    def dma_issue(self, port):
        self.dma_outstanding[port] += 1

    def dma_done(self, port, cycle):
        self.dma_outstanding[port] -= 1
        if self.dma_outstanding[port] == 0:
            self.dma_idle_since[port] = cycle

    # Error occurrences reported by the model and the testbench
    def occur(self, port, kind, cycle, header=0, uncertain=False):
        fatal = self.blocks[port].occur(kind, cycle, header, uncertain)
        if fatal and not uncertain:
            self.trigger(port, cycle, kind)
        return fatal

    def completion_result(self, port, result, tlp, cycle, uncertain=False):
        kind = COUNTER_KIND.get(result)
        if result == "malformed":
            kind = "CRS_CPL" if int(tlp.status) == 2 else "MALFORMED_TLP"
        if kind is None:
            return
        self.occur(port, kind, cycle, tlp_header(tlp), uncertain)

    # Hooks from the transaction model
    def on_ar(self, ar, target, pieces):
        if target.kind == "local":
            return
        port = target.port
        episode = self._episode_near(port, ar.cycle)
        if episode is None:
            return
        port_model = self.model.port_models[port]
        self.local_answers += 1
        inside = _inside(episode, ar.cycle)
        for piece in pieces:
            piece.maybe_unsent = True
            piece.contain_episode = episode
            if inside:
                piece.contain_mode = "error"
                if piece in port_model.expected:
                    port_model.expected.remove(piece)

    def front_end_targets(self, ar, target):
        """Targets the front end may have given a read. The local responder takes a read for
        a port whose containment is active at its AR, and near a trigger or a release the
        read may have gone either way."""
        if target.kind == "local":
            return frozenset({"local"})
        episode = self._episode_near(target.port, ar.cycle)
        if episode is None:
            return frozenset({target.port})
        if _inside(episode, ar.cycle):
            return frozenset({"local"})
        return frozenset({target.port, "local"})

    def _episode_near(self, port, cycle):
        for episode in reversed(self.episodes[port]):
            if episode.trigger <= cycle and (episode.release < 0
                                             or cycle <= episode.release + GRACE):
                return episode
        return None

    def on_request(self, port, tlp, cycle):
        """True when the TLP is handled here and the normal check must not run."""
        episode = self.current(port)
        if episode is not None and cycle > episode.trigger + GRACE:
            self.error(f"port {port} cycle {cycle}: request TLP sent while the port is "
                       f"contained: {tlp!r}")
            return True
        return False

    def drop_unsent_ahead(self, port, match):
        """Reads of one ID reach the port in AR order, so the pieces of the TLP's own ID ahead
        of the one it belongs to, which containment may have dropped, were never sent."""
        expected = self.model.port_models[port].expected
        mask = (1 << min(self.build.axi_id_bits, 8)) - 1
        key = match.ar.id & mask
        for piece in list(expected):
            if (piece.ar.serial, piece.index) > (match.ar.serial, match.index):
                break
            if (piece.ar.id & mask) == key and getattr(piece, "maybe_unsent", False):
                expected.remove(piece)
                piece.never_sent = True

    def on_completion(self, port, tlp, cycle):
        """'dropped' when the port drops the TLP, 'maybe' near a trigger, else None."""
        episode = self._episode_near(port, cycle)
        if episode is None or cycle < episode.trigger:
            return None
        block = self.blocks[port]
        if episode.release >= 0 and cycle > episode.release:
            return None
        if cycle > episode.trigger + GRACE:
            block.late_dropped = min(block.late_dropped + 1, 0xFFFF_FFFF)
            return "dropped"
        if cycle > episode.trigger:
            block.late_uncertain += 1
            return "maybe"
        return None

    def on_r(self, rid, data, resp, last, cycle):
        """Handle an R beat of a read that containment answers; None leaves it to the model."""
        model = self.model
        if self.r_stall_start is not None:
            self.observe_r(1, 1, cycle)
        if cycle != self.previous_r_cycle + 1:
            self.r_busy_since = cycle
        self.previous_r_cycle = cycle
        queue = model.by_id.get(rid)
        while queue and queue[0].beats_sent >= len(queue[0].beats):
            queue.popleft()
        if not queue:
            return None
        piece = queue[0]
        if piece.kind == "local" or piece.port < 0:
            return None
        mode = getattr(piece, "contain_mode", None)
        if mode is None:
            if piece.beats_sent:
                return None
            episode = self._affecting(piece, cycle)
            if episode is None:
                return None
            piece.contain_episode = episode
            near_trigger = cycle <= episode.trigger + GRACE or (
                self.last_stall_start is not None
                and self.last_stall_start <= episode.trigger + GRACE
                and self.first_beats_after_stall < PICKED_AHEAD)
            self.first_beats_after_stall += 1

            # Pieces picked before the trigger may wait for longer than the grace window while
            # R carries other beats without a break. They leave ahead of the port's first error
            # answer.
            picked_before = (not episode.error_seen and episode.picked_data < PICKED_AHEAD
                             and self.r_busy_since <= episode.trigger + GRACE)
            near_release = episode.release >= 0 and piece.ar.cycle >= episode.release - GRACE

            # A request TLP can leave only a running port, so a read whose TLP left after the
            # release was taken by the port after it and gets its normal answer. So does a
            # read that was still in the front end's queue at the release.
            queued_at_release = piece in episode.queued and episode.release >= 0 \
                and piece.ar.hold_end > episode.release + GRACE
            if _sent_after_release(piece, episode) or queued_at_release:
                mode = "normal"
            elif _error_form(piece, 0, self.build.beat_bytes, resp, data):
                mode = "error"
            elif near_trigger or near_release or piece.outcome == "error":
                mode = "normal"
            elif picked_before:
                mode = "normal"
                episode.picked_data += 1
            else:
                mode = "error"
            piece.contain_mode = mode
            if mode == "error" and cycle > episode.trigger + GRACE:
                episode.error_seen = True
        if mode == "normal":
            return None
        index = piece.beats_sent
        problems = []
        if not _error_form(piece, index, self.build.beat_bytes, resp, data):
            problems.append(f"RRESP {resp} with data that is not an error beat")
        expect_last = piece.last and index == len(piece.beats) - 1
        if bool(last) != expect_last:
            problems.append(f"RLAST {int(last)} expected {int(expect_last)}")
        if model.streaming is not None and model.streaming is not piece:
            problems.append(f"beat inside the piece of AR {model.streaming.ar.serial}")
        if problems:
            self.error(f"cycle {cycle}: R beat {index} of AR {piece.ar.serial} (ID {rid:#x} "
                       f"addr {piece.ar.addr:#x}) on contained port {piece.port}: "
                       + "; ".join(problems))
        if index == 0:
            piece.first_r_cycle = cycle
        piece.beats_sent += 1
        model.r_beats += 1
        if piece.beats_sent < len(piece.beats):
            model.streaming = piece
            return piece
        model.streaming = None
        piece.answered_cycle = cycle
        piece.outcome = piece.outcome or "error"
        piece.fail_reason = piece.fail_reason or "contained"
        model.last_answered[rid] = cycle
        port_model = model.port_models[piece.port]
        if piece.tag >= 0:
            port_model.tracker.retire(piece, cycle, False)
            episode = getattr(piece, "contain_episode", None)
            if episode is not None:
                episode.flushed.append(piece)
        elif getattr(piece, "contain_episode", None) is not None \
                and piece in piece.contain_episode.affected:
            piece.contain_episode.untagged.append(piece)
        if piece in port_model.open:
            port_model.open.remove(piece)
        if piece in port_model.expected:
            port_model.expected.remove(piece)
        queue.popleft()
        if piece.last:
            model.bursts_done += 1
            model.burst_answered(piece.ar, cycle)
        self.answered(piece, cycle)
        return piece

    def _affecting(self, piece, cycle):
        for episode in reversed(self.episodes[piece.port]):
            if episode.trigger < cycle and (episode.release < 0
                                            or piece.ar.cycle <= episode.release + GRACE):
                return episode
        return None

    def answered(self, piece, cycle):
        episode = getattr(piece, "contain_episode", None)
        if episode is None:
            return
        episode.last_answer = max(episode.last_answer, cycle)
        if piece in episode.affected:
            settings = piece.settings
            limit = settings.timeout_ticks * settings.tick_period(self.build) + ANSWER_MARGIN
            episode.answers.append((piece, cycle - episode.trigger, limit))

    def normal_answer(self, piece, cycle):
        """A read answered through the normal path while an episode was open. One that the
        port took only after the release has no answer time to keep."""
        for episode in self.episodes[piece.port] if piece.port >= 0 else []:
            if piece in episode.affected and not _sent_after_release(piece, episode):
                piece.contain_episode = episode
                self.answered(piece, cycle)
                return

    # Host writes
    def write_responses(self, burst, cycle):
        """Accepted B responses of a write that met containment, or None when it met none.
        The front end answers SLVERR for a write that reaches the head of AW while the port is
        contained, and the port loads SLVERR into a B while it is contained."""
        if burst.port is None or burst.port < 0 or burst.kind == "local":
            return None
        self._write_answered(burst, cycle)
        last_w = burst.last_w_cycle if burst.last_w_cycle >= 0 else burst.aw.cycle
        for episode in reversed(self.episodes[burst.port]):
            release = episode.release if episode.release >= 0 else cycle + GRACE + 1
            inside_low = episode.trigger + GRACE
            inside_high = release - GRACE
            if inside_low < burst.aw.cycle < inside_high:
                return {RESP_SLVERR}
            if inside_low <= last_w and cycle < inside_high:
                return {RESP_SLVERR}
            if episode.trigger - GRACE <= cycle and last_w <= release + GRACE:
                return {burst.resp, RESP_SLVERR}
        return None

    def _write_answered(self, burst, cycle):
        for episode in self.episodes[burst.port]:
            if burst in episode.affected_writes:
                episode.last_answer = max(episode.last_answer, cycle)
                settings = burst.settings
                limit = settings.timeout_ticks * settings.tick_period(self.build) + ANSWER_MARGIN
                episode.answers.append((burst, cycle - episode.trigger, limit))
                return

    def on_tx_contained(self, port, tlp, cycle):
        """A posted TLP or a completion that leaves a port after its trigger; True when it was
        flagged, so the normal check is skipped."""
        episode = self.current(port)
        if episode is None or cycle <= episode.trigger + GRACE:
            return False
        self.error(f"port {port} cycle {cycle}: TLP sent while the port is contained "
                   f"({cycle - episode.trigger} cycles after the trigger): {tlp!r}")
        return True

    def _drop_discarded_writes(self, port, episode):
        """Memory writes the port took before the release have sent their TLPs or had them
        discarded by then, so the write model stops waiting for the rest. A write whose B came
        before the release was answered before it, either by the front end with no TLP or by
        the port, whose release waited for the write engine and the queues to empty. The AW
        of such a write can fall inside the grace window, for example one answered SLVERR at
        the head of AW a few cycles before a release that finds the port already idle."""
        writes = self.model.writes
        queue = writes.posted[port]
        for burst in [burst for burst in queue if burst.aw.cycle < episode.release - GRACE
                      or 0 <= burst.b_cycle <= episode.release]:
            self._discard_write(queue, burst, episode.release)

    @staticmethod
    def _discard_write(queue, burst, cycle):
        queue.remove(burst)
        burst.discarded = True
        if burst.done_cycle < 0:
            burst.done_cycle = cycle

    def write_refused(self, burst, cycle):
        """A memory write answered SLVERR met containment, so its TLPs that had not left were
        dropped, or the front end answered it and it has none. When its B comes only after
        the release, no TLP of it can follow, so the write model stops waiting for them."""
        queue = self.model.writes.posted[burst.port]
        if burst in queue and self.current(burst.port) is None:
            self._discard_write(queue, burst, cycle)

    # Checks at the end of a test
    def answer_times(self):
        return [answer for episodes in self.episodes for episode in episodes
                for answer in episode.answers]

    def check_answers(self):
        problems = []
        for episodes in self.episodes:
            for episode in episodes:
                for piece in episode.affected:
                    if piece.beats_sent < len(piece.beats):
                        problems.append(f"port {episode.port}: AR {piece.ar.serial} outstanding "
                                        f"at the trigger at {episode.trigger} never answered")
                for burst in episode.affected_writes:
                    if burst.b_cycle < 0:
                        problems.append(f"port {episode.port}: AW {burst.aw.serial} outstanding "
                                        f"at the trigger at {episode.trigger} never answered")
                for request, elapsed, limit in episode.answers:
                    if elapsed > limit:
                        name = "AW" if hasattr(request, "w_beats") else "AR"
                        problems.append(f"port {episode.port}: {name} {request.ar.serial} "
                                        f"answered {elapsed} cycles after the trigger, limit "
                                        f"{limit}")
        return problems

    # TLPs the device model injects on purpose
    def on_injected(self, port, injected, cycle):
        contained = self.on_completion(port, injected, cycle)
        if contained == "dropped":
            return
        uncertain = contained == "maybe"
        counters = self.model.registers.counters[port]
        kind = injected.kind
        if kind == "malformed":
            counters["malformed"] += 1
            self.occur(port, "MALFORMED_TLP", cycle, injected.header, uncertain)
        elif kind == "unexpected":
            counters["unexpected"] += 1
            self.occur(port, "UNEXPECTED_CPL", cycle, injected.header, uncertain)
        elif kind == "request":
            counters["decode_error"] += 1
            self.occur(port, "UNSUPPORTED_REQ", cycle, injected.header, uncertain)
            if injected.tlp is not None and injected.tlp.is_nonposted():
                self.ur_expected.append((port, injected, cycle))
        elif kind == "overflow":
            counters["rx_overflow"] += 1
            self.occur(port, "RX_OVERFLOW", cycle, injected.header, uncertain)
        elif kind == "poisoned_request":
            self.occur(port, "POISONED_REQ", cycle, injected.header, uncertain)
        elif kind == "message":
            name = MESSAGE_NAMES.get(injected.code)
            if name is None:
                return
            self.occur(port, name, cycle, injected.header, uncertain)
            self.irq_expected.append((cycle, MESSAGE_RECORDS[name], port,
                                      injected.requester_id, 0, None))
        if uncertain:
            self.model.registers.uncertain[port].add(
                {"unexpected": "unexpected", "request": "decode_error"}.get(kind, "malformed"))

    def on_device_request(self, port, tlp, cycle):
        """A request or message from a device model that is not an injected fault."""
        self.on_completion(port, tlp, cycle)

    def on_tx_other(self, port, tlp, cycle):
        """A completion the block sends for an injected request; True when it was expected."""
        if self.posted_sink is not None and tlp.is_posted():
            self.posted_sink.append((port, tlp, cycle))
            return True
        for index, (expected_port, injected, sent) in enumerate(self.ur_expected):
            request = injected.tlp
            if expected_port == port and tlp.is_completion() and tlp.tag == request.tag \
                    and int(tlp.requester_id) == int(request.requester_id):
                del self.ur_expected[index]
                if int(tlp.status) != 1:
                    self.error(f"port {port} cycle {cycle}: completion for the unsupported "
                               f"{injected.detail} has status {int(tlp.status)}, UR expected")
                return True
        return self.accept_completions and tlp.is_completion()

    # Interrupt records
    def check_event_records(self, seen):
        """IRQ_EVENT records: one may be pending per port and kind, so occurrences while it
        waits share it. Each kind with enabled occurrences has between one record and one per
        occurrence, and a record no earlier than its last occurrence less the log skew. A record
        carries the severity of its kind when it left, which software may have rewritten since
        the occurrence."""
        problems = []
        events = [record for record in seen if record[1] == IRQ_EVENT_KIND]
        for port, block in enumerate(self.blocks):
            for code in range(len(block.counts)):
                expected = [item for item in block.irq_expected if item[1] == code]
                records = [record for record in events if record[2] == port
                           and record[5] & 0x1F == code and not record[5] >> 16 & 1]
                if not expected:
                    if records:
                        problems.append(f"port {port}: IRQ_EVENT record for kind {code} without "
                                        f"an enabled occurrence: {records[0]}")
                    continue
                if not 1 <= len(records) <= len(expected):
                    problems.append(f"port {port}: {len(records)} IRQ_EVENT records of kind "
                                    f"{code} for {len(expected)} occurrences")
                    continue
                last = max(item[0] for item in expected)
                timing_known = code != KIND["TIMEOUT"].code
                if timing_known and max(record[0] for record in records) < last - FIRST_LOG_SKEW:
                    problems.append(f"port {port}: no IRQ_EVENT record of kind {code} after its "
                                    f"last occurrence at cycle {last}")
                severities = {item[3] for item in expected} | block.severity_codes_between(
                    code, min(item[0] for item in expected), max(record[0] for record in records))
                for record in records:
                    if (record[5] >> 8) & 3 not in severities or record[5] & ~0x31F \
                            or record[3] or record[4]:
                        problems.append(f"port {port}: IRQ_EVENT record {record} for kind {code}"
                                        f", severities {sorted(severities)} expected")
        for record in events:
            if record[5] >> 16 & 1 and not self.blocks[record[2]].state_irq:
                problems.append(f"containment state record {record} with STATE_IRQ clear")
        return problems

    def may_be_dropped(self, port, arrival):
        """Whether an error message may have arrived while its port was contained, so that it
        was neither logged nor forwarded. That is the case only within the grace window after a
        trigger, because the model drops every message that arrives later and keeps the record
        of every message that arrived before."""
        return any(episode.trigger < arrival <= episode.trigger + GRACE
                   for episode in self.episodes[port])

    def check_records(self, seen):
        """Match every record taken on the interrupt stream with one the model expects.
        Requester ID and data set to None in an expectation are not compared."""
        problems = self.check_event_records(seen)
        seen = [record for record in seen if record[1] != IRQ_EVENT_KIND]
        left = list(seen)

        # Records that may have been dropped take what the certain ones leave, so an uncertain
        # expectation never takes the record of a certain one
        expected = sorted(self.irq_expected,
                          key=lambda item: self.may_be_dropped(item[2], item[0]))
        for cycle, kind, port, requester, address, data in expected:
            match = None
            for index, record in enumerate(left):
                if record[1] != kind or record[2] != port:
                    continue
                if requester is not None and record[3] != requester:
                    continue
                if data is not None and record[5] != data:
                    continue
                if record[4] != address:
                    continue
                match = index
                break
            if match is None:
                if not self.may_be_dropped(port, cycle):
                    problems.append(f"no interrupt record of kind {kind} from port {port} "
                                    f"(requester {requester}, data {data}) after cycle {cycle}")
            else:
                del left[match]
        for record in left:
            if record[1] in self.checked_record_kinds:
                problems.append(f"interrupt record not predicted: {record}")
        for port, injected, cycle in self.ur_expected:
            problems.append(f"port {port}: no UR completion for {injected.detail} sent at "
                            f"cycle {cycle}")
        return problems


IRQ_EVENT_KIND = 5
MESSAGE_NAMES = {0x30: "MSG_ERR_COR", 0x31: "MSG_ERR_NONFATAL", 0x33: "MSG_ERR_FATAL"}
MESSAGE_RECORDS = {"MSG_ERR_COR": 2, "MSG_ERR_NONFATAL": 3, "MSG_ERR_FATAL": 4}
