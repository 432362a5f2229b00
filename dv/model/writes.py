"""Host writes: AW decode, W beats, MWr and CfgWr checks, early B and per-ID B order."""

from collections import defaultdict, deque
from dataclasses import dataclass, field

from .frontend import (BURST_FIXED, BURST_WRAP, RESP_OKAY, RESP_SLVERR, ArRecord, beat_addresses,
                       decode)
from .read_order import entry_floor

FMT_MWR32 = 0x40
FMT_MWR64 = 0x60
FMT_CFGWR0 = 0x44
FMT_CFGWR1 = 0x45
FMT_CFGRD0 = 0x04
FMT_CFGRD1 = 0x05

STATUS_SC = 0
STATUS_UR = 1
STATUS_CRS = 2
STATUS_CA = 4

# The re-issue enters the non-posted queue within D*P + 16 cycles of the CRS, and then waits
# its turn in the queue and at the transmit arbiter
RETRY_QUEUE_SLACK = 48

CONTIGUOUS_FIRST = (0xF, 0xE, 0xC, 0x8)
CONTIGUOUS_LAST = (0xF, 0x7, 0x3, 0x1)


@dataclass
class AwRecord:
    id: int
    addr: int
    len: int
    size: int
    burst: int
    cycle: int = 0
    serial: int = 0


@dataclass
class WriteBurst:
    aw: AwRecord
    target: object
    kind: str  # "mem", "cfg0", "cfg1" or "local"
    port: int
    beats: list
    resp: int = RESP_OKAY
    w_beats: list = field(default_factory=list)
    last_w_cycle: int = -1
    b_cycle: int = -1
    at_port: bool = False

    # memory writes: strobed bytes, the MWr TLPs the cut gives, and the TLPs seen
    written: dict = field(default_factory=dict)
    fixed_bytes: list = field(default_factory=list)
    expected_ranges: list = field(default_factory=list)
    expected: list = None
    received: list = field(default_factory=list)
    tlps: int = 0
    checked: int = 0
    done_cycle: int = -1

    # configuration writes
    first_be: int = 0
    register: int = 0
    data: bytes = b""
    settings: object = None
    tag: int = -1
    tx_cycle: int = -1
    state: str = "queued"
    requests: int = 0
    crs_cycle: int = -1
    completion_cycle: int = -1
    quarantine: bool = False

    @property
    def ar(self):
        return self.aw

    @property
    def w_done(self):
        return self.last_w_cycle >= 0

    def sent_all(self):
        return self.expected is not None and len(self.received) >= len(self.expected)


def byte_enables(tlp):
    """Byte addresses a write TLP enables, ascending."""
    addresses = []
    base = tlp.address & ~3
    for index in range(tlp.length):
        if index == 0:
            mask = tlp.first_be
        elif index == tlp.length - 1:
            mask = tlp.last_be
        else:
            mask = 0xF
        for lane in range(4):
            if mask >> lane & 1:
                addresses.append(base + 4 * index + lane)
    return addresses


def be_problems(tlp):
    """Byte-enable rules of a memory write request."""
    length = tlp.length
    if length == 1:
        if tlp.first_be == 0:
            return "one-DW write with First BE 0000"
        if tlp.last_be != 0:
            return f"one-DW write with Last BE {tlp.last_be:04b}"
        return None
    if tlp.first_be == 0 or tlp.last_be == 0:
        return f"{length}-DW write with First BE {tlp.first_be:04b} Last BE {tlp.last_be:04b}"
    if length == 2 and tlp.address % 8 == 0:
        return None
    if tlp.first_be not in CONTIGUOUS_FIRST or tlp.last_be not in CONTIGUOUS_LAST:
        return (f"{length}-DW write at {tlp.address:#x} with non-contiguous enables "
                f"{tlp.first_be:04b}/{tlp.last_be:04b}")
    return None


def write_ranges(burst):
    """Address ranges of a burst, in the order its TLPs leave: one for INCR, the part from the
    start to the top of the wrap range and then the rest for WRAP, one per beat for FIXED."""
    beats = burst.beats
    if burst.aw.burst == BURST_FIXED:
        return [(lo, hi) for lo, hi in beats]
    if burst.aw.burst == BURST_WRAP:
        total = (burst.aw.len + 1) << burst.aw.size
        bottom = burst.aw.addr - burst.aw.addr % total
        top = bottom + total - 1
        ranges = [(burst.aw.addr, top)]
        if burst.aw.addr != bottom:
            ranges.append((bottom, burst.aw.addr - 1))
        return ranges
    return [(beats[0][0], beats[-1][1])]


def cut_tlps(lo, hi, enabled, mps):
    """MWr TLPs (address, Length, First BE, Last BE) for the strobed bytes of one range. Each run
    of consecutive strobed bytes inside an MPS block is one MWr, except that a run lying inside
    one aligned QW also takes the later runs that end inside that QW."""
    tlps = []
    block = lo
    while block <= hi:
        end = min(hi, (block // mps + 1) * mps - 1)
        runs = []
        for address in range(block, end + 1):
            if address not in enabled:
                continue
            if runs and runs[-1][-1] == address - 1:
                runs[-1].append(address)
            else:
                runs.append([address])
        index = 0
        while index < len(runs):
            chosen = list(runs[index])
            quad = runs[index][0] // 8
            index += 1
            if chosen[-1] // 8 == quad:
                while index < len(runs) and runs[index][-1] // 8 == quad:
                    chosen += runs[index]
                    index += 1
            first_dw = chosen[0] & ~3
            last_dw = chosen[-1] & ~3
            length = (last_dw - first_dw) // 4 + 1

            def enables(dw):
                return sum(1 << (address - dw) for address in chosen if address & ~3 == dw)

            tlps.append((first_dw, length, enables(first_dw),
                         enables(last_dw) if length > 1 else 0))
        block = end + 1
    return tlps


class HostWrites:
    def __init__(self, model):
        self.model = model
        self.build = model.build
        self.by_id = defaultdict(deque)
        self.w_owner = deque()
        self.w_early = deque()
        self.posted = [deque() for _ in range(self.build.ports)]
        self.config = [deque() for _ in range(self.build.ports)]
        self.memory_b = [deque() for _ in range(self.build.ports)]
        self.bursts = []
        self.aw_count = 0
        self.b_count = 0
        self.w_count = 0
        self.mwr_count = 0
        self.mwr_log = []
        self.crs_reads = None

    def reset(self):
        self.by_id.clear()
        self.w_owner.clear()
        self.w_early.clear()
        for queue in self.posted + self.config + self.memory_b:
            queue.clear()

    def error(self, text):
        self.model.error(text)

    # AW accepted
    def on_aw(self, aw):
        self.aw_count += 1
        aw.serial = self.aw_count
        probe = ArRecord(aw.id, aw.addr, 0, 0, aw.burst, False, aw.cycle)
        target = decode(probe, self.build, self.model.block, self.model.ports)
        kind = target.kind
        resp = RESP_OKAY
        if kind == "local":
            resp = target.resp
        elif kind in ("cfg0", "cfg1") and (aw.len != 0 or aw.size > 2):
            kind = "local"
            resp = RESP_SLVERR
        if kind == "local":
            self.model.registers.count_decode_error()
        burst = WriteBurst(aw, target, kind, target.port, beat_addresses(aw), resp)
        if kind != "local":
            burst.settings = _copy_settings(self.model.ports[target.port])
            burst.at_port = True
            registers = self.model.registers
            if self.model.containment.episodes[target.port]:
                registers.traffic_unknown(target.port, ("write_bursts", "write_responses"))
            else:
                registers.count_write(target.port, "write_bursts")
        self.bursts.append(burst)
        self.by_id[aw.id].append(burst)
        self.w_owner.append(burst)
        if kind == "mem":
            self.posted[burst.port].append(burst)
            self.memory_b[burst.port].append(burst)
        while self.w_early and self.w_owner:
            self._take_w(*self.w_early.popleft())
        return burst

    # W beat accepted; AXI4 W follows AW order, and W may come before its AW
    def on_w(self, data, strobe, last, cycle):
        self.w_count += 1
        if not self.w_owner:
            self.w_early.append((data, strobe, last, cycle))
            return
        self._take_w(data, strobe, last, cycle)

    def _take_w(self, data, strobe, last, cycle):
        burst = self.w_owner[0]
        index = len(burst.w_beats)
        burst.w_beats.append((data, strobe, cycle))
        final = index == burst.aw.len
        if bool(last) != final:
            self.error(f"cycle {cycle}: WLAST {int(last)} on beat {index} of AW {burst.aw.serial} "
                       f"with len {burst.aw.len}")
        if burst.kind == "mem":
            self._add_bytes(burst, index, data, strobe)
        if final:
            self.w_owner.popleft()
            burst.last_w_cycle = cycle
            if burst.kind == "mem":
                mps = max_payload_bytes(burst.settings)
                burst.expected = []
                for lo, hi in write_ranges(burst):
                    enabled = burst.fixed_bytes[len(burst.expected_ranges)] \
                        if burst.aw.burst == BURST_FIXED else burst.written
                    burst.expected_ranges.append((lo, hi))
                    burst.expected += [(tlp, enabled) for tlp in
                                       cut_tlps(lo, hi, enabled, mps)]
                if not burst.expected:
                    burst.done_cycle = cycle
                self._check_received(burst)
            elif burst.kind in ("cfg0", "cfg1"):
                self._config_data(burst)

    def _add_bytes(self, burst, index, data, strobe):
        """Strobes outside the beat's bytes are ignored, and a FIXED beat keeps its own."""
        beat_bytes = self.build.beat_bytes
        lo, hi = burst.beats[index]
        beat = {}
        for address in range(lo, hi + 1):
            lane = address % beat_bytes
            if strobe >> lane & 1:
                beat[address] = (data >> (8 * lane)) & 0xFF
        burst.written.update(beat)
        burst.fixed_bytes.append(beat)

    def _config_data(self, burst):
        """The strobes must lie in the DW that AWADDR names; no strobe at all is a CfgWr with
        First BE 0000."""
        beat_bytes = self.build.beat_bytes
        data, strobe, _ = burst.w_beats[0]
        dw_lane = (burst.aw.addr % beat_bytes) // 4
        if strobe & ~(0xF << (4 * dw_lane)):
            self.model.registers.traffic_unknown(burst.port, ("write_responses",))
            burst.kind = "local"
            burst.resp = RESP_SLVERR
            self.model.registers.count_decode_error()
            return
        burst.first_be = (strobe >> (4 * dw_lane)) & 0xF
        burst.register = burst.aw.addr & 0xFFC
        burst.data = ((data >> (32 * dw_lane)) & 0xFFFF_FFFF).to_bytes(4, "little")
        self.config[burst.port].append(burst)

    # Transmitted TLPs that belong to the write path or to a CRS re-issue
    def claim_tx(self, port, tlp, cycle):
        """Returns None for a TLP the read model takes, else the cycle its request entered."""
        fmt_type = (tlp.fmt << 5) | tlp.type
        if tlp.is_posted():
            self.on_posted(port, tlp, cycle)
            return -1
        if fmt_type in (FMT_CFGWR0, FMT_CFGWR1):
            burst = self.on_config_write(port, tlp, cycle)
            return burst.last_w_cycle if burst is not None else -1
        if fmt_type in (FMT_CFGRD0, FMT_CFGRD1):
            piece = self.model.crs.claim_request(port, tlp, cycle)
            if piece is not None:
                return entry_floor(piece.ar)
            if self.config_write_open(port):
                self.error(f"port {port} cycle {cycle}: CfgRd sent while a configuration write "
                           f"is outstanding")
        return None

    # Posted TLP from a port
    def on_posted(self, port, tlp, cycle):
        fmt_type = (tlp.fmt << 5) | tlp.type
        if fmt_type not in (FMT_MWR32, FMT_MWR64):
            self.error(f"port {port} cycle {cycle}: posted TLP {fmt_type:#04x} from the block")
            return None
        queue = self.posted[port]
        while queue and queue[0].sent_all():
            self._retire(port, queue.popleft(), cycle)
        if not queue:
            self.error(f"port {port} cycle {cycle}: MWr to {tlp.address:#x} with no write "
                       f"outstanding on the port")
            return None
        burst = queue[0]
        self.mwr_count += 1
        burst.tlps += 1
        payload = len(tlp.data) if tlp.data else 0
        self.mwr_log.append((port, cycle, payload))
        burst.received.append((tlp, cycle))
        self._check_received(burst)
        if burst.sent_all():
            queue.popleft()
            self._retire(port, burst, cycle)
        return burst

    def _check_received(self, burst):
        """Compare the TLPs seen so far with the cut, once the burst's last W beat is known.
        The TLPs of a burst can leave before its last beat, and the cut of its last bytes
        depends on that beat, so they wait here until then."""
        if burst.expected is None:
            return
        while burst.checked < len(burst.received):
            index = burst.checked
            tlp, cycle = burst.received[index]
            burst.checked += 1
            problems = self._tlp_problems(burst, index, tlp)
            if problems:
                want = burst.expected[index][0] if index < len(burst.expected) else None
                shape = (f"{want[1]} DW at {want[0]:#x} BE {want[2]:04b}/{want[3]:04b}"
                         if want else "nothing")
                self.error(f"port {burst.port} cycle {cycle}: MWr {index} of AW "
                           f"{burst.aw.serial} (ID {burst.aw.id:#x} addr {burst.aw.addr:#x} len "
                           f"{burst.aw.len} size {burst.aw.size} burst {burst.aw.burst}) is "
                           f"{tlp.length} DW at {tlp.address:#x} BE {tlp.first_be:04b}/"
                           f"{tlp.last_be:04b}, expected {shape}: " + "; ".join(problems))

    def _tlp_problems(self, burst, index, tlp):
        problems = []
        settings = self.model.ports[burst.port]
        fmt_type = (tlp.fmt << 5) | tlp.type
        expect_fmt = FMT_MWR32 if tlp.address >> 32 == 0 else FMT_MWR64
        if fmt_type != expect_fmt:
            problems.append(f"fmt/type {fmt_type:#04x} expected {expect_fmt:#04x}")
        if int(tlp.requester_id) != settings.requester_id:
            problems.append(f"requester {int(tlp.requester_id):#06x} expected "
                            f"{settings.requester_id:#06x}")
        if int(tlp.tc) != 0 or int(tlp.attr) != 0 or tlp.ep or tlp.td or tlp.th or tlp.tag:
            problems.append(f"TC {int(tlp.tc)} attr {int(tlp.attr)} EP {tlp.ep} TD {tlp.td} "
                            f"tag {tlp.tag}")
        rule = be_problems(tlp)
        if rule:
            problems.append(rule)
        if index >= len(burst.expected):
            problems.append(f"the burst needs only {len(burst.expected)} MWr")
            return problems
        (address, length, first_be, last_be), enabled = burst.expected[index]
        if (tlp.address, tlp.length, tlp.first_be, tlp.last_be) != (address, length, first_be,
                                                                     last_be):
            problems.append("shape differs")
            return problems
        data = bytes(tlp.data)
        for offset in range(4 * length):
            byte_address = address + offset
            mask = first_be if offset < 4 else (last_be if offset >= 4 * (length - 1) else 0xF)
            want = enabled.get(byte_address, 0) if mask >> (offset % 4) & 1 else 0
            if data[offset] != want:
                problems.append(f"byte at {byte_address:#x} is {data[offset]:#04x}, expected "
                                f"{want:#04x}")
                break
        return problems

    def _retire(self, port, burst, cycle):
        if burst.done_cycle < 0:
            burst.done_cycle = cycle

    # CfgWr from a port
    def on_config_write(self, port, tlp, cycle):
        queue = self.config[port]
        waiting = [burst for burst in queue if burst.state == "crs_wait"]
        if waiting:
            burst = waiting[0]
        else:
            fresh = [burst for burst in queue if burst.state == "queued"]
            if not fresh:
                self.error(f"port {port} cycle {cycle}: CfgWr with no configuration write "
                           f"outstanding: {tlp!r}")
                return None
            burst = fresh[0]
        self._check_config_header(port, burst, tlp, cycle)
        self._one_config_outstanding(port, cycle, burst)
        tracker = self.model.port_models[port].tracker
        if burst.state == "crs_wait":
            self._check_retry_delay(port, burst, cycle, "CfgWr")
            if tlp.tag != burst.tag:
                self.error(f"port {port} cycle {cycle}: CfgWr re-issued with tag {tlp.tag}, "
                           f"its first issue had tag {burst.tag}")
                tracker.owner.pop(burst.tag, None)
        current = tracker.owner.get(tlp.tag)
        if current is not None and current is not burst and current.state not in ("retired",):
            self.error(f"port {port} cycle {cycle}: CfgWr took tag {tlp.tag} while its piece "
                       f"is {current.state}")
        tracker.owner[tlp.tag] = burst
        if burst.tx_cycle < 0:
            burst.tx_cycle = cycle
        burst.tag = tlp.tag
        burst.state = "waiting"
        burst.requests += 1
        return burst

    def _check_config_header(self, port, burst, tlp, cycle):
        target = burst.target
        problems = []
        fmt_type = (tlp.fmt << 5) | tlp.type
        expect = FMT_CFGWR0 if burst.kind == "cfg0" else FMT_CFGWR1
        if fmt_type != expect:
            problems.append(f"fmt/type {fmt_type:#04x} expected {expect:#04x}")
        if tlp.length != 1 or tlp.first_be != burst.first_be or tlp.last_be != 0:
            problems.append(f"length {tlp.length} BE {tlp.first_be:04b}/{tlp.last_be:04b} "
                            f"expected 1 {burst.first_be:04b}/0000")
        completer = (target.bus << 8) | (target.device << 3) | target.function
        if int(tlp.completer_id) != completer or tlp.address != burst.register:
            problems.append(f"target {int(tlp.completer_id):#06x}/{tlp.address:#x} expected "
                            f"{completer:#06x}/{burst.register:#x}")
        settings = self.model.ports[port]
        if int(tlp.requester_id) != settings.requester_id:
            problems.append(f"requester {int(tlp.requester_id):#06x}")
        if int(tlp.tc) != 0 or int(tlp.attr) != 0 or tlp.ep:
            problems.append(f"TC {int(tlp.tc)} attr {int(tlp.attr)} EP {tlp.ep}")
        data = bytes(tlp.data)
        for lane in range(4):
            if burst.first_be >> lane & 1 and (len(data) < 4 or data[lane] != burst.data[lane]):
                problems.append(f"data {data.hex()} expected {burst.data.hex()} on BE "
                                f"{burst.first_be:04b}")
                break
        if problems:
            self.error(f"port {port} cycle {cycle}: CfgWr of AW {burst.aw.serial} (ID "
                       f"{burst.aw.id:#x} addr {burst.aw.addr:#x}): " + "; ".join(problems))

    def _one_config_outstanding(self, port, cycle, current):
        tracker = self.model.port_models[port].tracker
        read = tracker.cfg_open
        if read is not None and read.state in ("waiting", "crs_wait"):
            self.error(f"port {port} cycle {cycle}: configuration write sent while a "
                       f"configuration read is outstanding")
        for burst in self.config[port]:
            if burst is not current and burst.state in ("waiting", "crs_wait"):
                self.error(f"port {port} cycle {cycle}: second configuration write sent while "
                           f"AW {burst.aw.serial} is outstanding")

    def config_write_open(self, port):
        return any(burst.state in ("waiting", "crs_wait") for burst in self.config[port])

    def _check_retry_delay(self, port, piece, cycle, what):
        settings = piece.settings
        period = settings.tick_period(self.build)
        earliest = piece.crs_cycle + (settings.crs_retry_delay - 1) * period
        latest = piece.crs_cycle + settings.crs_retry_delay * period + 16 + RETRY_QUEUE_SLACK
        if not earliest <= cycle <= latest:
            self.error(f"port {port} cycle {cycle}: {what} re-issued {cycle - piece.crs_cycle} "
                       f"cycles after its CRS, expected between {earliest - piece.crs_cycle} "
                       f"and {latest - piece.crs_cycle}")

    # Completion for a configuration write; returns the counter name or None
    def on_completion(self, port, piece, tlp, cycle):
        """Checks in the order of the completion check table. UR, CA and a CRS past the
        re-issue limit answer OKAY with ERROR_ALL_ONES and SLVERR without it, and a failed
        check answers SLVERR in both modes."""
        if not isinstance(piece, WriteBurst):
            return None
        if piece.state != "waiting" or int(tlp.tc) != 0:
            return "unexpected"
        status = int(tlp.status)
        piece.completion_cycle = cycle
        settings = piece.settings
        soft_resp = RESP_OKAY if settings.error_all_ones else RESP_SLVERR
        piece.state = "answered"
        piece.quarantine = False
        if status == STATUS_UR:
            piece.resp = soft_resp
            return "ur"
        if status == STATUS_CA:
            piece.resp = soft_resp
            return "ca"
        if status == STATUS_CRS:
            if piece.requests <= settings.crs_retry_limit:
                piece.state = "crs_wait"
                piece.crs_cycle = cycle
            else:
                piece.resp = soft_resp
            return "crs"
        piece.resp = RESP_SLVERR
        piece.quarantine = True
        if status != STATUS_SC:
            return "malformed"
        if (tlp.byte_count or 4096) != 4:
            return "byte_count"
        if tlp.lower_address != 0:
            return "lower_addr"
        if tlp.has_data():
            return "payload"
        piece.resp = RESP_OKAY
        piece.quarantine = False
        return "ok"

    # B accepted
    def on_b(self, bid, resp, cycle):
        self.b_count += 1
        queue = self.by_id.get(bid)
        if not queue:
            self.error(f"cycle {cycle}: B for ID {bid:#x} with no write outstanding")
            return None
        burst = queue.popleft()
        burst.b_cycle = cycle
        if getattr(burst, "at_port", False):
            self.model.registers.count_write(burst.port, "write_responses")
        problems = []
        if not burst.w_done or burst.last_w_cycle >= cycle:
            problems.append(f"B before the last W beat (W beats {len(burst.w_beats)} of "
                            f"{burst.aw.len + 1})")
        elif burst.kind in ("cfg0", "cfg1") and burst.state != "answered":
            problems.append(f"B while the CfgWr is {burst.state}")
        elif burst.kind in ("cfg0", "cfg1") and burst.completion_cycle >= cycle:
            problems.append("B in the cycle of its completion")
        contained = self.model.containment.write_responses(burst, cycle)
        if contained is not None:
            problems = [problem for problem in problems if problem.startswith("B before")]
            if resp not in contained:
                problems.append(f"BRESP {resp} expected one of {sorted(contained)} for a write "
                                f"that met containment")
            elif resp == RESP_SLVERR and burst.kind == "mem":
                self.model.containment.write_refused(burst, cycle)
        elif resp != burst.resp:
            problems.append(f"BRESP {resp} expected {burst.resp}")
        if burst.kind == "mem":
            # Memory-write B responses of one port keep AW order across IDs
            order = self.memory_b[burst.port]
            if order and order[0] is not burst:
                problems.append(f"B ahead of AW {order[0].aw.serial} (ID {order[0].aw.id:#x}) "
                                f"of the same port")
            if burst in order:
                order.remove(burst)
        if problems:
            self.error(f"cycle {cycle}: B of AW {burst.aw.serial} (ID {bid:#x} addr "
                       f"{burst.aw.addr:#x} len {burst.aw.len} {burst.kind}): "
                       + "; ".join(problems))
        if burst.kind in ("cfg0", "cfg1") and burst in self.config[burst.port]:
            self.config[burst.port].remove(burst)
            tracker = self.model.port_models[burst.port].tracker
            tracker.retire(burst, cycle, burst.quarantine)
        return burst

    # Idle checks
    def outstanding(self):
        return [burst for queue in self.by_id.values() for burst in queue]

    def check_idle(self):
        problems = []
        left = self.outstanding()
        if left:
            first = left[0]
            problems.append(f"{len(left)} writes never got B, first AW {first.aw.serial} ID "
                            f"{first.aw.id:#x} addr {first.aw.addr:#x} {first.kind}")
        for port, queue in enumerate(self.posted):
            pending = [burst for burst in queue if not burst.sent_all()]
            if pending:
                first = pending[0]
                sent = len(first.received)
                want = len(first.expected) if first.expected is not None else "?"
                problems.append(f"port {port}: {len(pending)} writes not fully sent, first AW "
                                f"{first.aw.serial} with {sent} of {want} MWr")
            for burst in [burst for burst in queue if burst.sent_all()]:
                queue.remove(burst)
                self._retire(port, burst, -1)
        if self.w_early:
            problems.append(f"{len(self.w_early)} W beats without an AW")
        return problems


def max_payload_bytes(settings):
    return 128 << settings.max_payload


def _copy_settings(settings):
    from .block import _snapshot
    return _snapshot(settings)
