"""Peer-to-peer router: window decode, pair enables, forwarding, peer read entries and answers."""

from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from .containment import GRACE

# A block built without the router drops peer completions as unexpected and decodes no peer
# register block.
PEER_CONNECTED = True

# Peer read entries of a requester port, and its peer completion buffer in bytes
PEER_ENTRIES = 32
PEER_CPL_BUFFER = 8192

# Decode, the source buffer and the egress merge lie between the receive handshake and the
# forwarding, so timeout bounds run from the receive cycle (earliest) and the transmit cycle
# (latest), with this many cycles more for the entry hand and the requester's completion queue.
ANSWER_SLACK = 64

# The target port's containment reaches the entries through the hand, which visits one entry a
# cycle, and the answer then waits in the requester port's completion queue.
CONTAINED_ANSWER_LIMIT = 256

MEMORY_READS = {TlpType.MEM_READ, TlpType.MEM_READ_64}
MEMORY_WRITES = {TlpType.MEM_WRITE, TlpType.MEM_WRITE_64}

POSTED = "posted"
NONPOSTED = "nonposted"
COMPLETION = "completion"


def request_bytes(tlp):
    """First byte address and byte count of a memory read, as its completions count them."""
    if tlp.length == 1 and tlp.first_be == 0:
        return tlp.address, 1
    return tlp.address + tlp.get_first_be_offset(), tlp.get_be_byte_count()


def same_tlp(seen, expected):
    return (bytes(seen.pack_header()) == bytes(expected.pack_header())
            and bytes(seen.data or b"") == bytes(expected.data or b""))


class Expected:
    """One TLP a port must send for the router. `optional` ones may be missing, because the
    specification lets containment drop them."""

    def __init__(self, source, cls, tlp, cycle, entry=None, optional=False, check=None):
        self.source = source
        self.cls = cls
        self.tlp = tlp
        self.cycle = cycle
        self.entry = entry
        self.optional = optional
        self.check = check

    def matches(self, tlp):
        if self.check is not None:
            return self.check(tlp)
        return same_tlp(tlp, self.tlp)


class PeerEntry:
    """A forwarded peer read as the requester port's table keeps it."""

    def __init__(self, requester_port, target, request, cycle):
        self.requester_port = requester_port
        self.target = target
        self.request = request
        self.requester_id = int(request.requester_id)
        self.tag = request.tag
        self.next_address, self.total = request_bytes(request)
        self.remaining = self.total
        self.rx_cycle = cycle
        self.tx_cycle = None
        self.state = "waiting"
        self.ended_cycle = None
        self.answer = None
        self.before_last = (self.remaining, self.next_address)

    def __repr__(self):
        return (f"peer read {self.requester_id:#06x} tag {self.tag} from port "
                f"{self.requester_port} to port {self.target}, {self.remaining} of "
                f"{self.total} bytes left, {self.state}")


class PeerRouter:
    def __init__(self, model):
        self.model = model
        self.build = model.build
        self.ports = model.ports
        self.registers = model.registers
        self.expected = [[] for _ in range(self.build.ports)]
        self.entries = [[] for _ in range(self.build.ports)]
        self.delivered = [[] for _ in range(self.build.ports)]
        model.containment.listeners.append(self.on_trigger)

    def reset(self):
        for queue in self.expected + self.entries + self.delivered:
            queue.clear()

    def error(self, text):
        self.model.error(text)

    # Decode: the lowest other port whose enabled window holds the address
    def decode(self, source, address):
        for port, settings in enumerate(self.ports):
            if port == source:
                continue
            if any(window.holds(address) for window in settings.windows):
                return port
        return None

    def allowed(self, source, target):
        return bool(self.registers.peer_enable[source] >> target & 1) and source != target

    def weight(self, egress, source):
        value = (self.registers.peer_weight[egress] >> (4 * source)) & 0xF
        return value or 1

    def requester_port(self, requester_id, completing_port):
        bus = requester_id >> 8
        for port, settings in enumerate(self.ports):
            if port == completing_port or settings.secondary_bus == 0:
                continue
            if settings.secondary_bus <= bus <= settings.subordinate_bus:
                return port
        return None

    def contained(self, port, cycle):
        """True, False, or None within the grace window around a trigger or release."""
        containment = self.model.containment
        for episode in containment.episodes[port]:
            if episode.trigger - GRACE <= cycle <= episode.trigger + GRACE:
                return None
            if episode.release >= 0 and episode.release - GRACE <= cycle \
                    <= episode.release + GRACE:
                return None
            if episode.active_at(cycle):
                return True
        return False

    def _after_trigger(self, port, cycle):
        """Within the window after a trigger of the port whose outcome is uncertain."""
        episodes = self.model.containment.episodes[port]
        return any(episode.trigger <= cycle <= episode.trigger + GRACE
                   and (episode.release < 0 or cycle < episode.release - GRACE)
                   for episode in episodes)

    # Requests from a device, at their last beat on the receive stream
    def on_request(self, source, tlp, cycle, header=0):
        """Handles a memory request that decodes to a peer window. Returns True when the
        router or the pair enables decide its outcome, False when it goes to the host path."""
        if not self.registers.peer_connected or tlp.fmt_type not in MEMORY_READS | MEMORY_WRITES:
            return False
        target = self.decode(source, tlp.address)
        if target is None:
            return False
        write = tlp.fmt_type in MEMORY_WRITES
        if not self.allowed(source, target):
            self._disabled(source, tlp, cycle, header)
            return True
        # A TLP whose first beat came while its source was contained is dropped whole, even
        # when its tail comes after release
        first_beat = getattr(tlp, "sop_cycle", None)
        states = {self.contained(source, cycle)}
        if first_beat is not None:
            states.add(self.contained(source, first_beat))
        source_state = True if True in states else (None if None in states else False)
        if source_state is True:
            return True
        target_state = self.contained(target, cycle)
        optional = source_state is None
        if write:
            if target_state is True:
                return True
            self.expected[target].append(
                Expected(source, POSTED, tlp, cycle, optional=optional or target_state is None))
            return True
        entry = PeerEntry(source, target, tlp, cycle)
        self.entries[source].append(entry)
        if source_state is None and self._after_trigger(source, cycle):
            # Forwarded or dropped, the read meets its requester port contained, which ends
            # the entry without an answer, as a trigger does for the entries already waiting
            entry.state = "quarantined"
            entry.ended_cycle = cycle
            self.expected[target].append(Expected(source, NONPOSTED, tlp, cycle, entry=entry,
                                                  optional=True))
            return True
        if target_state is True:
            self._answer(entry, CplStatus.UR, cycle, optional=optional)
            return True
        self.expected[target].append(Expected(source, NONPOSTED, tlp, cycle, entry=entry,
                                              optional=optional or target_state is None))
        return True

    def _disabled(self, source, tlp, cycle, header):
        """A disabled pair is an unsupported request of the source port."""
        self.registers.counters[source]["decode_error"] += 1
        self.model.containment.occur(source, "UNSUPPORTED_REQ", cycle, header)
        if tlp.fmt_type in MEMORY_WRITES:
            return
        first, total = request_bytes(tlp)
        completer = self.ports[source].requester_id

        def check(seen, tlp=tlp, first=first, total=total, completer=completer):
            return (seen.fmt_type == TlpType.CPL and int(seen.status) == int(CplStatus.UR)
                    and int(seen.requester_id) == int(tlp.requester_id) and seen.tag == tlp.tag
                    and int(seen.completer_id) == completer
                    and (seen.byte_count or 4096) == total
                    and seen.lower_address == first & 0x7F)

        self.expected[source].append(Expected("inbound", COMPLETION, tlp, cycle, check=check))

    # Answers of the router itself
    def _answer(self, entry, status, cycle, optional=False):
        answer = Tlp()
        answer.fmt_type = TlpType.CPL
        answer.status = status
        answer.completer_id = PcieId.from_int(self.ports[entry.target].requester_id)
        answer.requester_id = PcieId.from_int(entry.requester_id)
        answer.tag = entry.tag
        answer.tc = entry.request.tc
        answer.attr = entry.request.attr
        answer.byte_count = entry.remaining & 0xFFF
        answer.lower_address = entry.next_address & 0x7F
        entry.state = "answering"
        entry.answer = Expected("router", COMPLETION, answer, cycle, entry=entry,
                                optional=optional)
        self.expected[entry.requester_port].append(entry.answer)
        return entry.answer

    def on_trigger(self, port, cycle, cause):
        """Containment of a target answers its waiting entries with UR, and containment of a
        requester ends them without an answer."""
        for entries in self.entries:
            for entry in entries:
                if entry.state != "waiting":
                    continue
                if entry.requester_port == port:
                    entry.state = "quarantined"
                    entry.ended_cycle = cycle
                    self._drop_expected(entry)
                elif entry.target == port:
                    self._answer(entry, CplStatus.UR, cycle)
                    for item in self.expected[port]:
                        if item.entry is entry:
                            item.optional = True
        for egress, queue in enumerate(self.expected):
            for item in list(queue):
                if item.source == port and item.cls == COMPLETION and item.entry is not None \
                        and item.cycle >= cycle - GRACE and item.entry.state == "free" \
                        and item.entry.target == port:
                    self._alternative_answer(item.entry, cycle)
                if egress == port or item.source == port:
                    item.optional = True

    def _alternative_answer(self, entry, cycle):
        """The router's UR answer for the bytes that the entry's last completion carried, in
        case that completion had not left the router when its completing port was contained.
        Either one may reach the requester."""
        remaining, next_address = entry.before_last
        answer = Tlp()
        answer.fmt_type = TlpType.CPL
        answer.status = CplStatus.UR
        answer.completer_id = PcieId.from_int(self.ports[entry.target].requester_id)
        answer.requester_id = PcieId.from_int(entry.requester_id)
        answer.tag = entry.tag
        answer.tc = entry.request.tc
        answer.attr = entry.request.attr
        answer.byte_count = remaining & 0xFFF
        answer.lower_address = next_address & 0x7F
        self.expected[entry.requester_port].append(
            Expected("router", COMPLETION, answer, cycle, entry=entry, optional=True))

    def _drop_expected(self, entry):
        for queue in self.expected:
            for item in queue:
                if item.entry is entry:
                    item.optional = True

    # Completions received on a port for another requester ID
    def on_completion(self, port, tlp, cycle, uncertain=False):
        """For a completion whose requester ID is not the port's own: 'forwarded',
        'unexpected', 'dropped' where a contained port drops it without a count, or 'uncertain'
        where a trigger or release nearby leaves the count open."""
        requester = int(tlp.requester_id)
        requester_port = self.requester_port(requester, port)
        if requester_port is None or not self.registers.peer_connected:
            return "unexpected"
        entry = None
        for candidate in self.entries[requester_port]:
            if candidate.requester_id == requester and candidate.tag == tlp.tag \
                    and candidate.target == port and candidate.state != "free":
                entry = candidate
                break
        if entry is not None and entry.state == "answering" and uncertain \
                and entry.target == port:
            return "dropped"
        if entry is None or entry.state != "waiting":
            # A contained requester port drops its completions without a count
            requester_state = self.contained(requester_port, cycle)
            if requester_state is True:
                return "dropped"
            return "unexpected" if requester_state is False else "uncertain"
        if entry.tx_cycle is None:
            self.error(f"port {port} cycle {cycle}: completion for {entry} before its read left "
                       f"port {port}")
            return "unexpected"
        window = self.deadline_window(entry)
        if window is not None and cycle >= window[0]:
            self.error(f"port {port} cycle {cycle}: completion for {entry} arrives inside its "
                       f"timeout window {window}, which the test must avoid")
        byte_count = tlp.byte_count or 4096
        status = int(tlp.status)
        if byte_count != entry.remaining:
            return "unexpected"
        entry.before_last = (entry.remaining, entry.next_address)
        if status == int(CplStatus.SC):
            if not tlp.has_data() or tlp.lower_address != entry.next_address & 0x7F:
                return "unexpected"
            delivered = min(len(tlp.data) - (tlp.lower_address & 3), entry.remaining)
            entry.remaining -= delivered
            entry.next_address += delivered
        else:
            entry.remaining = 0
        self.expected[requester_port].append(
            Expected(port, COMPLETION, tlp, cycle, entry=entry, optional=uncertain))
        if entry.remaining <= 0:
            entry.state = "free"
            entry.ended_cycle = cycle
        return "forwarded"

    def deadline_window(self, entry):
        settings = self.ports[entry.requester_port]
        ticks = settings.timeout_ticks
        if ticks == 0:
            return None
        period = settings.tick_period(self.build)
        low = entry.rx_cycle + (ticks - 1) * period
        high = (entry.tx_cycle if entry.tx_cycle is not None else entry.rx_cycle) \
            + (ticks + 1) * period + ANSWER_SLACK
        return low, high

    def quarantine_end(self, entry):
        settings = self.ports[entry.requester_port]
        period = settings.tick_period(self.build)
        start = entry.tx_cycle if entry.tx_cycle is not None else entry.rx_cycle
        return start + (2 * settings.timeout_ticks + 2) * period + ANSWER_SLACK

    # TLPs on a port's transmit stream
    def claim_tx(self, port, tlp, cycle):
        """True when the TLP is one the router had to send on this port."""
        queue = self.expected[port]
        index = next((position for position, item in enumerate(queue) if item.matches(tlp)),
                     None)
        if index is None:
            return self._timeout_answer(port, tlp, cycle)
        item = queue[index]
        for earlier in queue[:index]:
            if earlier.source == item.source and earlier.cls == item.cls \
                    and not earlier.optional:
                self.error(f"port {port} cycle {cycle}: {tlp.fmt_type.name} from port "
                           f"{item.source} passed an earlier {earlier.tlp.fmt_type.name} of the "
                           f"same source and class received at cycle {earlier.cycle}")
                break
        del queue[index]
        for earlier in list(queue[:index]):
            if earlier.source == item.source and earlier.cls == item.cls and earlier.optional:
                queue.remove(earlier)
        self.delivered[port].append((item, tlp, cycle))
        entry = item.entry
        if entry is not None and item.cls == NONPOSTED:
            entry.tx_cycle = cycle
            waiting = sum(1 for other in self.entries[entry.requester_port]
                          if other.state == "waiting" and other.tx_cycle is not None)
            if waiting > PEER_ENTRIES:
                self.error(f"port {port} cycle {cycle}: {waiting} peer reads of port "
                           f"{entry.requester_port} outstanding, more than {PEER_ENTRIES}")
        if entry is not None and item is entry.answer:
            self._answered(entry, tlp, cycle)
        return True

    def _timeout_answer(self, port, tlp, cycle):
        """A CA completion to a waiting entry of this requester port is its timeout answer."""
        if not tlp.is_completion():
            return False
        for entry in self.entries[port]:
            if entry.state != "waiting" or entry.requester_id != int(tlp.requester_id) \
                    or entry.tag != tlp.tag:
                continue
            answer = self._answer(entry, CplStatus.CA, cycle)
            if not same_tlp(tlp, answer.tlp):
                self.expected[port].remove(answer)
                entry.state = "waiting"
                entry.answer = None
                return False
            self.expected[port].remove(answer)
            window = self.deadline_window(entry)
            if window is None or not window[0] <= cycle <= window[1]:
                self.error(f"port {port} cycle {cycle}: timeout answer for {entry} outside its "
                           f"window {window}")
            self._drop_expected(entry)
            self.registers.counters[port]["timeout"] += 1
            self.model.containment.occur(port, "TIMEOUT", cycle)
            self.delivered[port].append((answer, tlp, cycle))
            self._answered(entry, tlp, cycle)
            entry.timed_out = cycle
            return True
        return False

    def _answered(self, entry, tlp, cycle):
        entry.state = "quarantined"
        entry.ended_cycle = cycle
        entry.answered_cycle = cycle

    # Idle
    def pending(self):
        return [item for queue in self.expected for item in queue if not item.optional]

    def waiting(self):
        return [entry for entries in self.entries for entry in entries
                if entry.state in ("waiting", "answering")]

    def check_idle(self):
        problems = []
        for port, queue in enumerate(self.expected):
            for item in queue:
                if not item.optional:
                    problems.append(f"port {port}: peer {item.tlp.fmt_type.name} from "
                                    f"{item.source} received at cycle {item.cycle} never sent")
                    break
        for entry in self.waiting():
            if entry.state == "answering":
                continue
            problems.append(f"{entry} never ended")
            break
        return problems
