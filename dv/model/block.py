"""Transaction model of the whole block: AR in, request TLPs and R beats predicted and checked."""

from collections import defaultdict, deque

from .config import BlockSettings, PortSettings
from .crs import CrsRetry
from .containment import ContainmentModel
from .frontend import decode
from .latency import LatencyCheck
from .outbound import Piece, cut, ranges_cover_burst
from .peer import PeerRouter
from .read_order import ID_LOW_BITS, RequestOrder, arrival
from .reassembly import begin, check_completion, expected_beat
from .registers import RegisterModel
from .tracker import TagTracker
from .ordering import OrderingChecker
from .writes import HostWrites

# The sequencer frees a cell when it reads it, a few beats before the beat reaches R.
ADMISSION_SLACK_CELLS = 8


class PortModel:
    def __init__(self, build, index, settings, errors):
        self.build = build
        self.index = index
        self.settings = settings
        self.errors = errors
        self.expected = deque()
        self.tracker = TagTracker(build, index, settings, errors)
        self.counters = defaultdict(int)
        self.open = []
        self.peak_cells = 0
        self.order = RequestOrder(self, build.axi_id_bits)
        self.tracker.reuse_hook = self.order.explain_reuse

    def reset(self):
        self.expected.clear()
        self.tracker.reset()
        self.open.clear()
        self.order.reset()

    def held_cells(self):
        """Cells still to be streamed by the pieces issued and not yet answered. A cell is
        freed as the R sequencer reads it, which is at most a few beats ahead of R."""
        total = 0
        for piece in self.open:
            cells = {address // 64 for lo, hi in piece.beats[piece.beats_sent:]
                     for address in (lo, hi)}
            total += min(len(cells), piece.cells())
        return total


class TclModel:
    def __init__(self, build, log=None):
        self.build = build
        self.log = log
        self.errors = []
        self.block = BlockSettings()
        self.ports = [PortSettings() for _ in range(build.ports)]
        self.port_models = [PortModel(build, index, self.ports[index], self.errors)
                            for index in range(build.ports)]
        self.registers = RegisterModel(build, self.block, self.ports, self.port_models)
        self.by_id = defaultdict(deque)
        self.open_bursts = defaultdict(list)
        self.ar_count = 0
        self.shared_headers = 0
        self.bursts_done = 0
        self.streaming = None
        self.last_answered = {}
        self.r_beats = 0
        self.events = []
        self.pieces = []
        self.writes = HostWrites(self)
        self.crs = CrsRetry(self)
        self.ordering = OrderingChecker(self)
        self.completion_hooks = [self.writes.on_completion, self.crs.on_completion]
        self.containment = ContainmentModel(self)
        self.registers.containment = self.containment
        self.peer = PeerRouter(self)
        self.latency = LatencyCheck(self)

    # Reset drops everything in flight without responses
    def reset(self):
        self.by_id.clear()
        self.open_bursts.clear()
        self.streaming = None
        self.last_answered.clear()
        for port in self.port_models:
            port.reset()
        self.registers.reset()
        self.writes.reset()
        self.ordering.reset()
        self.containment.reset()
        self.peer.reset()
        self.latency.reset()

    def error(self, text):
        self.errors.append(text)
        if self.log is not None:
            self.log.error(text)

    # AR accepted by the block
    def on_ar(self, ar):
        self.ar_count += 1
        ar.serial = self.ar_count
        target = decode(ar, self.build, self.block, self.ports)
        if target.kind == "local":
            piece = Piece(ar, -1, "local", _beats(ar), True, target=target)
            piece.local_resp = target.resp
            piece.outcome = "local"
            piece.state = "complete"
            pieces = [piece]
            self.port_models_counter(target)
        else:
            settings = self.ports[target.port]
            pieces = cut(ar, target, _snapshot(settings), ar.serial, self.build)
            if not ranges_cover_burst(ar, pieces):
                self.error(f"model: pieces of AR {ar} do not tile the burst")
            port = self.port_models[target.port]
            for piece in pieces:
                begin(piece, _snapshot(settings))
                port.expected.append(piece)
        rid = ar.id & ((1 << self.build.axi_id_bits) - 1)
        for piece in pieces:
            self.by_id[rid].append(piece)
            self.pieces.append(piece)
            self.latency.on_piece(rid, piece)
        self._hold(ar, target)
        self.containment.on_ar(ar, target, pieces)
        return target, pieces

    # Per-ID target rule of the front end
    def _id_key(self, ar):
        return ar.id & ((1 << min(self.build.axi_id_bits, ID_LOW_BITS)) - 1)

    def _hold(self, ar, target):
        """A read waits in the front end's queue while an earlier read of its ID is open at
        another target, and every later read of the ID waits with it. A read that the local
        responder answers because its port is contained has the local responder as target.

        `held` is set while the rule holds the read for certain and `hold_open` while it may
        hold it. They differ only when containment leaves the target of a read open."""
        ar.target_key = "local" if target.kind == "local" else target.port
        ar.targets = self.containment.front_end_targets(ar, target)
        bursts = self.open_bursts[self._id_key(ar)]
        ar.held, ar.hold_open = _blocked(ar, bursts)
        if not (ar.held or ar.hold_open):
            _join_released(ar, bursts)
        bursts.append(ar)

    def burst_answered(self, ar, cycle):
        """RLAST of a read: later reads of its ID whose hold ends now leave the read queue."""
        bursts = self.open_bursts[self._id_key(ar)]
        if ar in bursts:
            bursts.remove(ar)
        self._update_holds(bursts, cycle)

    def widen_target(self, ar, targets, cycle):
        """Containment found that a read may have gone to either target after all, so the
        holds of the later reads of its ID become uncertain."""
        ar.targets = frozenset(targets)
        self._update_holds(self.open_bursts[self._id_key(ar)], cycle, widened=True)

    def _update_holds(self, bursts, cycle, widened=False):
        released = 0
        for index, other in enumerate(bursts):
            certain, possible = _blocked(other, bursts[:index])

            # A hold that a wider target makes uncertain may never have been, so it has no end
            if other.held and not certain:
                other.held = False
                if not widened:
                    other.hold_end = cycle
            if possible and not other.hold_open:
                other.hold_open = True
                other.hold_late = -1
            elif other.hold_open and not possible:
                other.hold_open = False
                other.hold_late = cycle
                other.hold_rank = released
                released += 1
                self.containment.on_hold_end(other, cycle)

    def port_models_counter(self, target):
        self.registers.count_decode_error()

    # Request TLP seen on a port's transmit stream
    def on_request(self, port_index, tlp, cycle):
        port = self.port_models[port_index]
        if self.containment.on_request(port_index, tlp, cycle):
            return None
        if not port.expected:
            self.error(f"port {port_index} cycle {cycle}: unexpected request TLP {tlp!r}")
            return None
        piece, mismatches, shared = port.order.take(tlp)
        self.containment.drop_unsent_ahead(port_index, piece)
        if shared:
            self.shared_headers += 1
        fmt_type = (tlp.fmt << 5) | tlp.type
        if fmt_type != piece.fmt_type:
            mismatches.append(f"fmt/type {fmt_type:#04x} expected {piece.fmt_type:#04x}")
        if tlp.length != piece.length:
            mismatches.append(f"length {tlp.length} expected {piece.length}")
        if tlp.first_be != piece.first_be or tlp.last_be != piece.last_be:
            mismatches.append(f"BE {tlp.first_be:x}/{tlp.last_be:x} expected "
                              f"{piece.first_be:x}/{piece.last_be:x}")
        if int(tlp.requester_id) != port.settings.requester_id:
            mismatches.append(f"requester {int(tlp.requester_id):#06x} expected "
                              f"{port.settings.requester_id:#06x}")
        if int(tlp.tc) != 0 or int(tlp.attr) != 0 or tlp.ep or tlp.td or tlp.th:
            mismatches.append(f"TC {int(tlp.tc)} attr {int(tlp.attr)} EP {tlp.ep} TD {tlp.td}")
        if piece.kind in ("cfg0", "cfg1"):
            target = piece.target
            completer = (target.bus << 8) | (target.device << 3) | target.function
            if int(tlp.completer_id) != completer or tlp.address != (target.register & 0xFFC):
                mismatches.append(f"config target {int(tlp.completer_id):#06x}/"
                                  f"{tlp.address:#x} expected {completer:#06x}/"
                                  f"{target.register & 0xFFC:#x}")
        elif tlp.address != piece.address:
            mismatches.append(f"address {tlp.address:#x} expected {piece.address:#x}")
        if mismatches:
            self.error(f"port {port_index} cycle {cycle}: request for AR {piece.ar.serial} "
                       f"(id {piece.ar.id:#x} addr {piece.ar.addr:#x}) piece {piece.index}: "
                       + "; ".join(mismatches))
        port.tracker.issue(piece, tlp, cycle)
        port.open.append(piece)
        held = port.held_cells()
        port.peak_cells = max(port.peak_cells, held)
        if held > self.build.cells + ADMISSION_SLACK_CELLS:
            self.error(f"port {port_index} cycle {cycle}: piece issued while {held} cells are "
                       f"held, more than the {self.build.cells} cells of the buffer")
        return piece

    # Completion accepted by a port's receive stream
    def on_completion(self, port_index, tlp, cycle):
        port = self.port_models[port_index]
        counters = self.registers.counters[port_index]
        contained = self.containment.on_completion(port_index, tlp, cycle)
        if contained == "dropped":
            return "dropped"
        if tlp.fmt_type in (_locked_types()) or tlp.fmt in (1, 3):
            counters["malformed"] += 1
            self.containment.completion_result(port_index, "malformed", tlp, cycle)
            return "malformed"
        if int(tlp.requester_id) != port.settings.requester_id:
            routed = self.peer.on_completion(port_index, tlp, cycle, contained == "maybe")
            if routed == "forwarded":
                return "peer"
            if routed == "dropped":
                return "dropped"
            maybe = contained == "maybe" or routed == "uncertain"
            counters["unexpected"] += 1
            self.containment.completion_result(port_index, "unexpected", tlp, cycle, maybe)
            if maybe:
                self.registers.uncertain[port_index].add("unexpected")
            return "unexpected"
        piece = port.tracker.lookup(tlp.tag)
        self.latency.on_completion(port_index, piece, tlp)
        for hook in self.completion_hooks:
            result = hook(port_index, piece, tlp, cycle)
            if result is not None:
                counters[result] += 1
                return result
        if piece is not None and piece.state == "waiting":
            window = port.tracker.window(piece)
            if window is not None:
                low, high = window
                if cycle > high:
                    self._timeout(port, piece, cycle)
                elif cycle >= low:
                    piece.ambiguous = True
        result = check_completion(piece, tlp, port.settings, cycle)
        counters[result] += 1
        self.containment.completion_result(port_index, result, tlp, cycle, contained == "maybe")
        if contained == "maybe":
            self.registers.uncertain[port_index].add(result)
        if piece is not None and piece.ambiguous:
            self.registers.uncertain[port_index].update(
                {"timeout", "unexpected", result})
        return result

    def _timeout(self, port, piece, cycle):
        piece.state = "failed"
        piece.outcome = "error"
        piece.fail_reason = "timeout"
        piece.quarantine = True
        self.registers.counters[port.index]["timeout"] += 1
        self.containment.occur(port.index, "TIMEOUT", cycle)

    # R beat seen on the host slave
    def on_r(self, rid, data, resp, last, cycle):
        contained = self.containment.on_r(rid, data, resp, last, cycle)
        if contained is not None:
            return contained
        self.r_beats += 1
        queue = self.by_id.get(rid)
        while queue and queue[0].beats_sent >= len(queue[0].beats):
            queue.popleft()
        if not queue:
            self.error(f"cycle {cycle}: R beat for ID {rid:#x} with no read outstanding")
            return None
        piece = queue[0]
        if self.streaming is not None and self.streaming is not piece:
            other = self.streaming
            self.error(f"cycle {cycle}: R beat of ID {rid:#x} inside piece of ID "
                       f"{other.ar.id:#x} (AR {other.ar.serial}) after "
                       f"{other.beats_sent} of {len(other.beats)} beats")
        index = piece.beats_sent
        if index == 0 and piece.twin:
            self.port_models[piece.port].order.settle_first_beat(
                piece, lambda candidate: self._first_beat_fits(candidate, resp, data, cycle))
        # A piece can time out in the non-posted queue, and its MRd still leaves later
        if piece.kind != "local" and piece.state == "queued" and not piece.queue_timeout:
            port = self.port_models[piece.port]
            earliest = port.tracker.earliest_timeout(piece)
            if earliest is not None and cycle >= earliest:
                self._timeout(port, piece, cycle)

                # Answered, but its MRd is still expected once credits return
                piece.state = "queued"
                piece.queue_timeout = True
            else:
                self.error(f"cycle {cycle}: R beat for AR {piece.ar.serial} (ID {rid:#x} addr "
                           f"{piece.ar.addr:#x}) piece {piece.index}, whose request was never "
                           f"sent")
        # A configuration request in its CRS delay keeps the deadline of its first issue
        if piece.kind != "local" and piece.state in ("waiting", "crs_wait"):
            port = self.port_models[piece.port]
            window = port.tracker.window(piece)
            if window is not None and cycle >= window[0]:
                self._timeout(port, piece, cycle)
            else:
                self.error(f"cycle {cycle}: R beat for AR {piece.ar.serial} (ID {rid:#x} addr "
                           f"{piece.ar.addr:#x}) piece {piece.index} before its completion "
                           f"(tag {piece.tag}, {piece.remaining} bytes still to come)")
        if index == 0:
            piece.first_r_cycle = cycle
            previous = self.last_answered.get(rid, -1)
            piece.at_head = previous < piece.final_rx_cycle
        beat_bytes = self.build.beat_bytes
        exp_resp, lanes = expected_beat(piece, index, beat_bytes)
        problems = []
        if resp != exp_resp or any(
                value is not None and ((data >> (8 * lane)) & 0xFF) != value
                for lane, value in lanes.items()):
            alternative_ok = False
            if piece.ambiguous:
                alternative_ok = _beat_agrees(piece, index, resp, data, beat_bytes, "error")
                if alternative_ok and index == 0:
                    piece.outcome = "error"
                    piece.fail_reason = "timeout"
                    piece.quarantine = True
            if not alternative_ok:
                if resp != exp_resp:
                    problems.append(f"RRESP {resp} expected {exp_resp}")
                bad = [lane for lane, value in lanes.items() if value is not None
                       and ((data >> (8 * lane)) & 0xFF) != value]
                if bad:
                    lane = bad[0]
                    problems.append(f"{len(bad)} lanes differ, first lane {lane}: "
                                    f"{(data >> (8 * lane)) & 0xFF:#04x} expected "
                                    f"{lanes[lane]:#04x}")
        expect_last = piece.last and index == len(piece.beats) - 1
        if bool(last) != expect_last:
            problems.append(f"RLAST {int(last)} expected {int(expect_last)}")
        if problems:
            self.error(f"cycle {cycle}: R beat {index} of AR {piece.ar.serial} (ID {rid:#x} "
                       f"addr {piece.ar.addr:#x} len {piece.ar.len} size {piece.ar.size} burst "
                       f"{piece.ar.burst}) piece {piece.index} {piece.kind} outcome "
                       f"{piece.outcome or piece.state} {piece.fail_reason}: "
                       + "; ".join(problems))
        piece.beats_sent += 1
        if piece.beats_sent >= len(piece.beats):
            self.streaming = None
            piece.answered_cycle = cycle
            self.last_answered[rid] = cycle
            self.containment.normal_answer(piece, cycle)
            if piece.kind != "local":
                port = self.port_models[piece.port]
                port.tracker.retire(piece, cycle, getattr(piece, "quarantine", False))
                if piece in port.open:
                    port.open.remove(piece)
            queue.popleft()
            if piece.last:
                self.bursts_done += 1
                self.burst_answered(piece.ar, cycle)
        elif piece.kind != "local":
            self.streaming = piece
        return piece

    def _first_beat_fits(self, piece, resp, data, cycle):
        """Whether the first R beat can belong to the piece with the TLP it holds now."""
        beat_bytes = self.build.beat_bytes
        if piece.state in ("waiting", "crs_wait"):
            window = self.port_models[piece.port].tracker.window(piece)
            return (window is not None and cycle >= window[0]
                    and _beat_agrees(piece, 0, resp, data, beat_bytes, "error"))
        if piece.state not in ("complete", "failed"):
            return False
        return _beat_agrees(piece, 0, resp, data, beat_bytes) or (
            piece.ambiguous and _beat_agrees(piece, 0, resp, data, beat_bytes, "error"))

    def outstanding_pieces(self):
        return [piece for queue in self.by_id.values() for piece in queue
                if piece.beats_sent < len(piece.beats)]

    def check_idle(self):
        problems = []
        for port in self.port_models:
            if port.expected:
                problems.append(f"port {port.index}: {len(port.expected)} pieces never sent")
        problems += self.containment.check_answers()
        left = self.outstanding_pieces()
        if left:
            first = left[0]
            problems.append(f"{len(left)} pieces never answered, first AR {first.ar.serial} "
                            f"ID {first.ar.id:#x} addr {first.ar.addr:#x} state {first.state}")
        problems += self.writes.check_idle()
        problems += self.peer.check_idle()
        return problems


def _beat_agrees(piece, index, resp, data, beat_bytes, outcome=None):
    """Whether a beat matches the piece's expected beat, or the one of another outcome."""
    saved = piece.outcome
    if outcome is not None:
        piece.outcome = outcome
    expected_resp, lanes = expected_beat(piece, index, beat_bytes)
    piece.outcome = saved
    return resp == expected_resp and all(
        value is None or ((data >> (8 * lane)) & 0xFF) == value for lane, value in lanes.items())


def _blocked(ar, earlier):
    """Whether the open reads of the ID ahead of a read hold it for certain, and whether they
    may hold it. Each read has the set of targets the front end may have given it."""
    certain = any(other.held or not other.targets & ar.targets for other in earlier)
    possible = any(other.hold_open or other.targets != ar.targets or len(ar.targets) > 1
                   for other in earlier)
    return certain, possible


def _join_released(ar, earlier):
    """A released read of the ID that may not have left the held set yet still holds this
    read, which joins its chain and leaves at the earliest at its own AR. Its window ends one
    rotation after the window of that read."""
    pending = [other for other in earlier
               if not other.hold_open and other.hold_late >= 0 and arrival(other)[1] >= ar.cycle]
    if not pending:
        return
    last = max(pending, key=lambda other: arrival(other)[1])
    ar.hold_end = ar.cycle
    ar.hold_late = last.hold_late
    ar.hold_rank = last.hold_rank + 1
    ar.behind_release = True


def _beats(ar):
    from .frontend import beat_addresses
    return beat_addresses(ar)


def _snapshot(settings):
    copy = PortSettings(**{k: v for k, v in settings.__dict__.items() if k != "windows"})
    copy.windows = list(settings.windows)
    return copy


def _locked_types():
    from cocotbext.pcie.core.tlp import TlpType
    return {TlpType.CPL_LOCKED, TlpType.CPL_LOCKED_DATA}
