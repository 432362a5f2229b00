"""Completion-to-R latency of every piece that heads its ID, passes its barrier and finds R free."""

from bisect import bisect_left, bisect_right
from collections import Counter

from cocotbext.pcie.core.tlp import TlpType

ATTR_RO = 0x2

# Requirements, Targets: final completion beat to the first R beat
LATENCY_BOUND = 8

MEMORY_WRITES = {TlpType.MEM_WRITE, TlpType.MEM_WRITE_64}

# Containment answers and drops follow rules of their own around a trigger and a release
CONTAINMENT_MARGIN = 64


def _request_of(tlp):
    """The Tlp inside a received object, or None where the stream carried raw beats."""
    if tlp is None or not getattr(tlp, "injected", False):
        return tlp if hasattr(tlp, "is_completion") else None
    return tlp.tlp


class LatencyCheck:
    """Checks the latency target on every piece that the interface specification binds, and
    counts the pieces it leaves out by reason. The ports show nothing of the posted numbering
    but B, so the k-th B of a port is taken to retire no more than its k-th received MWr."""

    def __init__(self, model):
        self.model = model
        self.bound = LATENCY_BOUND
        self.reset()

    def reset(self):
        ports = self.model.build.ports
        self.numbered = [0] * ports
        self.writes = [[] for _ in range(ports)]
        self.b_cycles = [[] for _ in range(ports)]
        self.lost_writes = [False] * ports
        self.last_of_id = {}
        self.stalls = []
        self.beat_cycles = []
        self.beat_pieces = []
        self.left_out = Counter()
        self.checked = 0
        self.behind = 0
        self.late = 0
        self.worst = None

    # Inputs from the monitors
    def on_piece(self, rid, piece):
        piece.id_previous = self.last_of_id.get(rid)
        self.last_of_id[rid] = piece

    def on_rx(self, port, tlp):
        request = _request_of(tlp)
        if request is not None and (request.is_completion() or request.is_nonposted()):
            return
        if getattr(tlp, "kind", None) == "unexpected" and request is None:
            return
        self.numbered[port] += 1
        if request is not None and request.fmt_type in MEMORY_WRITES:
            self.writes[port].append(self.numbered[port])

    def on_completion(self, port, piece, tlp):
        if piece is None or piece.state != "waiting":
            return
        if not int(tlp.attr) & ATTR_RO:
            piece.barrier_number = self.numbered[port]

    def on_dma_b(self, port, cycle):
        self.b_cycles[port].append(cycle)
        if len(self.b_cycles[port]) > len(self.writes[port]):
            self.lost_writes[port] = True

    def on_r_stall(self, cycle):
        self.stalls.append(cycle)

    def on_r(self, piece, cycle):
        self.beat_cycles.append(cycle)
        self.beat_pieces.append(piece)
        if piece is not None and piece.beats_sent == 1 and piece.first_r_cycle == cycle:
            self._check(piece, cycle)

    # Conditions of the target
    def _retired(self, port, cycle):
        """Lowest posted number certain to have retired before the cycle."""
        answered = bisect_left(self.b_cycles[port], cycle)
        if not answered or self.lost_writes[port]:
            return 0
        return self.writes[port][answered - 1]

    def _ended_by_completion(self, piece):
        if piece.final_rx_cycle < 0 or piece.ambiguous:
            return False
        return piece.outcome in ("data", "all_ones") or piece.fail_reason in ("ur", "ca")

    def _waits_at_barrier(self, piece):
        """Memory reads answered with an error never wait, configuration reads always do."""
        return piece.outcome != "error" or piece.kind in ("cfg0", "cfg1")

    def _contained_near(self, piece, until):
        low = piece.final_rx_cycle - CONTAINMENT_MARGIN
        for episode in self.model.containment.episodes[piece.port]:
            release = episode.release if episode.release >= 0 else until
            if episode.trigger <= until + CONTAINMENT_MARGIN and release >= low:
                return True
        return getattr(piece, "contain_mode", None) == "error"

    def reason_left_out(self, piece, until):
        """Why the target does not bind the piece, or None where it does."""
        if piece.kind == "local" or piece.port < 0:
            return "local responder"
        if not self._ended_by_completion(piece):
            return "no final completion"
        if self._contained_near(piece, until):
            return "containment"
        final = piece.final_rx_cycle
        previous = getattr(piece, "id_previous", None)
        if previous is not None and not 0 <= previous.answered_cycle <= final:
            return "earlier read of its ID open"
        barrier = getattr(piece, "barrier_number", 0)
        if self._waits_at_barrier(piece) and barrier > self._retired(piece.port, final):
            return "barrier not passed for certain"
        return None

    def _goes_ahead(self, other, piece):
        """Whether a piece may take R ahead of one that became ready at its final beat."""
        if other is None or other.kind == "local" or other.port != piece.port:
            return True
        if other.final_rx_cycle <= piece.final_rx_cycle:
            return True
        return self.reason_left_out(other, other.first_r_cycle) is not None

    def deadline(self, piece, first):
        """Latest first R beat. Each piece that may go ahead and holds R by the deadline moves
        it to the cycle after its last beat."""
        limit = piece.final_rx_cycle + self.bound
        start = bisect_left(self.beat_cycles, piece.final_rx_cycle)
        for index in range(start, len(self.beat_cycles)):
            cycle = self.beat_cycles[index]
            if cycle >= first or cycle > limit:
                break
            other = self.beat_pieces[index]
            if other is piece or not self._goes_ahead(other, piece):
                continue
            end = cycle
            if other is not None and other.answered_cycle >= cycle:
                end = other.answered_cycle
            limit = max(limit, end + 1)
        return limit

    def _check(self, piece, first):
        reason = self.reason_left_out(piece, first)
        if reason is None:
            limit = self.deadline(piece, first)
            low = bisect_left(self.stalls, piece.final_rx_cycle)
            high = bisect_right(self.stalls, min(limit, first - 1))
            if high > low:
                reason = "RREADY low"
        if reason is not None:
            self.left_out[reason] += 1
            return
        self.checked += 1
        latency = first - piece.final_rx_cycle
        self.worst = latency if self.worst is None else max(self.worst, latency)
        if latency > self.bound:
            self.behind += 1
        if first > limit:
            self.late += 1
            self.model.error(
                f"cycle {first}: first R beat of AR {piece.ar.serial} (ID {piece.ar.id:#x} addr "
                f"{piece.ar.addr:#x}) piece {piece.index} on port {piece.port}, tag {piece.tag}, "
                f"{latency} cycles after its final completion beat in cycle "
                f"{piece.final_rx_cycle}, later than cycle {limit} allowed with R free "
                f"({len(piece.beats)} beats at {piece.first:#x}); R from that beat: "
                f"{self._r_runs(piece, first)}")

    def _r_runs(self, piece, first):
        """Runs of R cycles from a piece's final completion beat to its first R beat."""
        runs = []
        cycle = piece.final_rx_cycle
        index = bisect_left(self.beat_cycles, cycle)
        while cycle < first:
            if index < len(self.beat_cycles) and self.beat_cycles[index] == cycle:
                other = self.beat_pieces[index]
                if other is None:
                    what = "unknown beat"
                else:
                    ahead = "may go ahead" if self._goes_ahead(other, piece) else "ready later"
                    ended = other.outcome or other.state
                    what = (f"AR {other.ar.serial} port {other.port} ({ended}, "
                            f"{len(other.beats)} beats at {other.first:#x}) completed in "
                            f"{other.final_rx_cycle}, {ahead}")
                index += 1
            else:
                what = "idle"
            if runs and runs[-1][2] == what and runs[-1][1] == cycle - 1:
                runs[-1][1] = cycle
            else:
                runs.append([cycle, cycle, what])
            cycle += 1
        return ", ".join(f"{low}-{high} {what}" if high > low else f"{low} {what}"
                         for low, high, what in runs)

    def summary(self):
        text = f"latency check: {self.checked} pieces checked, {self.late} late"
        if self.worst is not None:
            text += (f", worst {self.worst} cycles from the final completion beat, "
                     f"{self.behind} past {self.bound} cycles behind pieces that held R")
        if self.left_out:
            text += ", left out: " + ", ".join(
                f"{count} {reason}" for reason, count in sorted(self.left_out.items()))
        return text
