"""Cycle-level testbench of the reassembly engine.

The tag tracker is modelled here (state flops, issue table read port with one
cycle of latency, admission count, quarantine hand), a device model sends the
completions of every issued piece, and the R beats are checked against the
reference model. The engine decides when an injected event takes its slot, so
the order of slots is read from its input register, and the model decides what
each slot does. The completion driver stands in for the receive parser and its
completion FIFO, and leaves the input empty in the cycles that the parser's
gaps would empty (see gap_rule).
"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import reasm_model as m

def pack(fields):
    """Pack (width, value) pairs, first pair in the most significant bits."""
    value = 0
    for width, item in fields:
        value = (value << width) | (int(item) & ((1 << width) - 1))
    return value


def issue_bits(piece, tag_bits, id_bits):
    return pack([(tag_bits, piece.tag), (id_bits, piece.id), (2, piece.kind), (1, piece.flush),
                 (1, piece.write), (1, piece.vendor_id), (9, piece.beats), (6, piece.addr & 63), (3, piece.size), (1, piece.last),
                 (13, piece.byte_count), (7, piece.lower_addr), (3, piece.tc), (3, 0),
                 (7, piece.cells)])


def header_bits(cpl, tag_field):
    return pack([(1, cpl.with_data), (1, 0), (3, cpl.tc), (3, 2 * int(cpl.ro)), (1, cpl.ep),
                 (10, cpl.length & 0x3FF), (16, 0), (3, cpl.status), (1, 0),
                 (13, cpl.byte_count), (16, 0x0100), (10, tag_field), (7, cpl.lower_addr)])


def unpack_write(value, tag_bits):
    return (value >> (tag_bits + 3)) & 1, (value >> 3) & ((1 << tag_bits) - 1), value & 7


class TestbenchError(AssertionError):
    pass


class Env:
    def __init__(self, dut, seed, rcb=64, error_all_ones=False, contained=False,
                 ready_prob=1.0, valid_prob=1.0, latency=(8, 40), quarantine_cycles=3000,
                 issue_prob=1.0, order="random", barrier=False, crs_visible=False,
                 crs_limit=0, crs_delay=(20, 60), gaps=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.data_bits = len(dut.rd_data_o)
        self.tag_bits = len(dut.entry_read_tag_o)
        self.tags = 1 << self.tag_bits
        self.id_bits = len(dut.rd_id_o)
        self.cells = 1 << (len(dut.release_cells_o) - 1)
        self.data_bytes = self.data_bits // 8
        self.lanes = self.data_bits // 32
        self.rcb = rcb
        self.error_all_ones = error_all_ones
        self.contained = contained
        self.ready_prob = ready_prob
        self.valid_prob = valid_prob
        self.latency = latency
        self.quarantine_cycles = quarantine_cycles
        self.issue_prob = issue_prob
        self.order = order
        self.barrier = barrier
        self.barrier_waits = 0
        self.crs_visible = crs_visible
        self.crs_limit = crs_limit
        self.crs_delay = crs_delay
        self.gaps = gaps
        self.gap_ports = hasattr(dut, "event_asks_o")
        self.memory = self.rng.randbytes((1 << 20) + 8192)
        self.handles = {}
        self.written = {}
        self.cycle = 0
        self.errors = []
        self.expire_source = None
        self.flush_source = None
        self.reset_state()

    # ------------------------------------------------------------------
    # State

    def reset_state(self):
        self.model = m.CheckModel(self.rcb, self.crs_visible, self.crs_limit)
        self.writes = []
        self.retry_due = deque()
        self.crs_waits = 0
        self.reissues = 0
        self.write_ready = 1
        self.state = [m.FREE] * self.tags
        self.state_word = 0
        self.written = {}
        self.table = [0] * self.tags
        self.pool = deque(range(self.tags))
        self.quarantined = []
        self.reserved = 0
        self.issue_queue = deque()
        self.issuing = None
        self.expected = {}
        self.pending = {}
        self.inject = deque()
        self.packet = None
        self.packet_index = 0
        self.cpl_taken = False
        self.entered = deque()
        self.slots = deque()
        self.pending_writes = []
        self.read_tag = None
        self.current = None
        self.current_beats = None
        self.current_index = 0
        self.first_valid_cycle = None
        self.expire_offer = None
        self.flush_offer = None
        self.dut_events = {name: 0 for name in m.EVENT_BITS}
        self.cfg_retires = 0
        self.cfg_issues = 0
        self.answered = []
        self.latencies = []
        self.gap_now = False
        self.event_gap_last = False
        self.gaps_owed = 0
        self.asks_seen = 0
        self.doubt_seen = 1
        self.gaps_made = 0
        self.refused = 0
        self.outstanding = 0
        self.rd_ready = 1
        self.posted = 0xFFC0 if self.barrier else 0
        self.visible = self.posted
        self.visible_history = deque(maxlen=4)
        self.posted_history = deque()

    def h(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.dut
            for part in name.split("."):
                handle = getattr(handle, part)
            self.handles[name] = handle
        return handle

    def put(self, name, value):
        if self.written.get(name) != value:
            self.h(name).value = value
            self.written[name] = value

    def get(self, name):
        # The raw string read is much faster than building a LogicArray
        text = self.h(name)._handle.get_signal_val_binstr()
        try:
            return int(text, 2)
        except ValueError:
            self.fail(f"{name} is unknown: {text}")

    def set_state(self, tag, state):
        self.state[tag] = state
        self.state_word = (self.state_word & ~(7 << (3 * tag))) | (state << (3 * tag))

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        raise TestbenchError(self.errors[-1])

    # ------------------------------------------------------------------
    # Scenario interface

    def add_piece(self, piece):
        self.issue_queue.append(piece)
        if piece.write:
            self.writes.append(piece)
        else:
            self.expected.setdefault(piece.id, deque()).append(piece)
        self.outstanding += 1

    def idle(self):
        return (self.outstanding == 0 and not self.issue_queue and self.packet is None
                and not self.slots and not self.entered
                and not any(self.pending.values()) and not self.inject
                and not self.retry_due
                and all(s in (m.FREE, m.QUARANTINED) for s in self.state))

    # ------------------------------------------------------------------
    # Clock, reset and the cycle loop

    async def start(self):
        self.dut.rst_ni.value = Immediate(0)
        self.dut.clk_i.value = Immediate(0)
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def drive_idle(self):
        d = self.dut
        d.rcb_128_i.value = int(self.rcb == 128)
        d.error_all_ones_i.value = int(self.error_all_ones)
        d.crs_visible_i.value = int(self.crs_visible)
        d.crs_retry_limit_i.value = self.crs_limit
        d.cfg_wr_done_ready_i.value = 1
        d.contained_i.value = int(self.contained)
        d.cpl_valid_i.value = 0
        d.cpl_sop_i.value = 0
        d.cpl_eop_i.value = 0
        d.cpl_dw_count_i.value = 0
        d.cpl_data_i.value = 0
        d.cpl_hdr_i.value = 0
        d.cpl_malformed_i.value = 0
        d.issue_valid_i.value = 0
        d.issue_i.value = 0
        d.entry_read_i.value = 0
        d.tag_state_i.value = 0
        d.expire_valid_i.value = 0
        d.expire_i.value = 0
        d.flush_valid_i.value = 0
        d.flush_i.value = 0
        d.cpl_posted_seq_i.value = 0
        d.inbound_visible_seq_i.value = 0
        d.rd_ready_i.value = 1
        self.written = {}

    async def run(self, max_cycles, until=None, hook=None):
        """Run cycles until the condition holds (checked each cycle) or fail at max_cycles."""
        for _ in range(max_cycles):
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            self.commit()
            if hook is not None:
                hook(self)
            self.drive()
            await ReadOnly()
            self.sample()
            if until is not None and until(self):
                return
        if until is not None:
            self.fail(f"not done after {max_cycles} cycles ({self.outstanding} pieces outstanding)")

    # ------------------------------------------------------------------
    # Register updates of the modelled tracker and the drivers

    def commit(self):
        for kind, tag, state in self.pending_writes:
            self.set_state(tag, state)
            if kind in ("retire", "answer") and state == m.FREE:
                self.release_tag(tag)
            if kind in ("retire", "answer") and state == m.QUARANTINED:
                self.quarantined.append((self.cycle + self.quarantine_cycles, tag))
        self.pending_writes = []
        while self.quarantined and self.quarantined[0][0] <= self.cycle:
            _, tag = self.quarantined.pop(0)
            self.set_state(tag, m.FREE)
            self.release_tag(tag)
        if self.issuing is not None:
            piece = self.issuing
            self.issuing = None
            self.set_state(piece.tag, m.WAITING)
            self.table[piece.tag] = issue_bits(piece, self.tag_bits, self.id_bits)
            self.model.issue(piece)
            cpls = piece.completions or m.split_completions(self.rng, piece, self.memory, self.rcb)
            piece.completions = cpls
            if getattr(piece, "lost", False):
                piece.completions = cpls = []
            if self.latency is not None:
                self.send_later(piece, cpls)

    def send_later(self, piece, cpls):
        ready = self.cycle + self.rng.randint(*(self.latency or (8, 40)))
        self.pending.setdefault(piece.tag, deque()).extend((ready, c) for c in cpls)

    def release_tag(self, tag):
        """Return a tag to the free list. Completions of its old piece that the device has
        not sent yet are dropped, because a flushed or failed tag has waited out its
        quarantine."""
        self.pool.append(tag)
        self.pending.pop(tag, None)

    def drive(self):
        self.put("tag_state_i", self.state_word)
        self.put("entry_read_i", self.table[self.read_tag] if self.read_tag is not None else 0)

        # Issue one piece when a tag and its cells are free. As in the outbound read engine, a
        # configuration request waits while another one is outstanding.
        self.put("issue_valid_i", 0)
        if self.issue_queue and self.pool and self.rng.random() < self.issue_prob:
            piece = self.issue_queue[0]
            is_cfg = piece.kind in (m.CFG0, m.CFG1)
            if self.reserved + piece.cells <= self.cells and not (
                    is_cfg and self.cfg_issues > self.cfg_retires):
                self.cfg_issues += is_cfg
                self.issue_queue.popleft()
                piece.tag = self.pool.popleft()
                for cpl in piece.completions:
                    cpl.tag = piece.tag
                self.reserved += piece.cells
                self.issuing = piece
                piece.issue_cycle = self.cycle
                self.put("issue_valid_i", 1)
                self.put("issue_i", issue_bits(piece, self.tag_bits, self.id_bits))

        self.drive_completion()

        # The modelled timer wheel offers a CRS retry once its delay has passed
        if self.expire_offer is None and self.retry_due and self.retry_due[0][0] <= self.cycle:
            self.expire_offer = (m.CRS_RETRY, self.retry_due.popleft()[1])

        for name, offer_name, source in (("expire", "expire_offer", self.expire_source),
                                         ("flush", "flush_offer", self.flush_source)):
            offer = getattr(self, offer_name)
            if offer is None and source is not None:
                offer = source(self)
                setattr(self, offer_name, offer)
            self.put(f"{name}_valid_i", int(offer is not None))
            if offer is not None:
                self.put(f"{name}_i", (offer[0] << self.tag_bits) | offer[1])

        self.put("contained_i", int(self.contained))
        if self.barrier:
            self.drive_barrier()
        self.rd_ready = int(self.rng.random() < self.ready_prob)
        self.put("rd_ready_i", self.rd_ready)
        self.write_ready = int(self.rng.random() < self.ready_prob)
        self.put("cfg_wr_done_ready_i", self.write_ready)

    def drive_barrier(self):
        """Inbound posted writes arrive at random and become visible in bursts, or, with a
        manual barrier, the test sets both numbers."""
        if self.barrier == "manual":
            self.put("inbound_visible_seq_i", self.visible)
            self.visible_history.append(self.visible)
            return
        if self.rng.random() < 0.3:
            self.posted = (self.posted + 1) & 0xFFFF
        self.posted_history.append(self.posted)
        if len(self.posted_history) > 150:
            self.posted_history.popleft()
        if self.rng.random() < 0.01:
            self.visible = self.posted_history[0]
        self.put("inbound_visible_seq_i", self.visible)
        self.visible_history.append(self.visible)

    def drive_completion(self):
        if self.packet is None:
            choice = None
            if self.inject:
                choice = self.inject[0]
                if choice[0] > self.cycle:
                    choice = None
                else:
                    self.inject.popleft()
            if choice is None:
                ready = [t for t, q in self.pending.items() if q and q[0][0] <= self.cycle]
                if ready and self.rng.random() < self.valid_prob:
                    tag = self.rng.choice(ready) if self.order == "random" else min(
                        ready, key=lambda t: self.pending[t][0][0])
                    choice = self.pending[tag].popleft()
            if choice is not None:
                self.packet = self.make_beats(choice[1], choice[2] if len(choice) > 2 else None)
                self.packet_index = 0
        # A beat once offered stays on the bus until it is taken
        held = self.written.get("cpl_valid_i") == 1 and not self.cpl_taken
        self.cpl_taken = False
        gap = self.gap_now and not held
        if gap or self.packet is None or (self.packet_index > 0 and not held and
                                          self.rng.random() > self.valid_prob):
            self.put("cpl_valid_i", 0)
            self.gap_rule(None)
            return
        beat = self.packet["beats"][self.packet_index]
        self.gap_rule(self.packet)
        cpl = self.packet["cpl"]
        if (self.packet_index == len(self.packet["beats"]) - 1 and not held
                and cpl.piece is not None and cpl.final_of_piece):
            cpl.piece.final_offer_cycle = self.cycle
        self.put("cpl_valid_i", 1)
        self.put("cpl_sop_i", int(self.packet_index == 0))
        self.put("cpl_eop_i", int(self.packet_index == len(self.packet["beats"]) - 1))
        self.put("cpl_dw_count_i", beat[1])
        self.put("cpl_data_i", beat[0])
        self.put("cpl_hdr_i", self.packet["hdr"] if self.packet_index == 0 else 0)
        self.put("cpl_malformed_i", int(self.packet["cpl"].malformed and
                                        self.packet_index == len(self.packet["beats"]) - 1))
        # The parser hands each beat on with the posted number current at its arrival
        self.put("cpl_posted_seq_i", self.posted)

    def gap_rule(self, packet):
        """The receive parser's gaps, one cycle ahead. The beat offered now was taken from the
        link in the cycle before, when the parser chose its ready for the cycle after. A final
        beat whose payload needs one more row than it has beats is followed by a gap while the
        engine doubts its second cell. Each event the engine accepted gets a gap of its own at
        a TLP boundary, never right after another event's gap."""
        self.gap_now = False
        if not self.gaps:
            return
        if packet is None:
            boundary = self.packet is None or self.packet_index == 0
            spill = False
        else:
            boundary = self.packet_index == len(packet["beats"]) - 1
            cpl = packet["cpl"]
            length = (cpl.length & 0x3FF) or 1024
            shift = (cpl.lower_addr >> 2) & (self.lanes - 1)
            spill = (boundary and bool(cpl.with_data)
                     and shift + ((length - 1) & (self.lanes - 1)) >= self.lanes)
        self.gaps_owed += self.asks_seen
        spill_gap = spill and bool(self.doubt_seen)
        event_gap = self.gaps_owed > 0 and boundary and not self.event_gap_last
        self.event_gap_last = event_gap and not spill_gap
        if self.event_gap_last:
            self.gaps_owed -= 1
        self.gap_now = spill_gap or event_gap
        self.gaps_made += self.gap_now

    def make_beats(self, cpl, tag_field=None):
        tag_field = cpl.tag if tag_field is None else tag_field
        beats = []
        if cpl.with_data:
            dws = cpl.dws
            for first in range(0, len(dws), self.lanes):
                chunk = dws[first:first + self.lanes]
                data = 0
                for i, dw in enumerate(chunk):
                    data |= dw << (32 * i)
                data |= self.rng.getrandbits(32 * (self.lanes - len(chunk))) << (32 * len(chunk))
                beats.append((data, len(chunk) % 32))
        else:
            beats.append((self.rng.getrandbits(self.data_bits), 0))
        return {"cpl": cpl, "hdr": header_bits(cpl, tag_field), "beats": beats,
                "in_range": tag_field < self.tags}

    # ------------------------------------------------------------------
    # Sampling in the read-only phase

    def sample(self):
        get = self.get
        # Slot order of the read-modify-write stage. A slot reaches S1 the cycle
        # after it is taken and its checks see the tag state one cycle later, so
        # the model applies each slot then.
        if self.entered and self.entered[0][0] == self.cycle:
            self.slots.append((self.cycle + 1, "cpl", self.entered.popleft()[1]))
        if get("u_reasm.u_rmw.s1_valid_q") and get("u_reasm.u_rmw.s1_event_q"):
            self.slots.append((self.cycle + 1, "event", (get("u_reasm.u_rmw.s1_event_kind_q"),
                                                         get("u_reasm.u_rmw.s1_tag_q"))))
        while self.slots and self.slots[0][0] == self.cycle:
            _, kind, item = self.slots.popleft()
            if kind == "cpl":
                self.model.completion(item["cpl"], item["in_range"], self.cycle - 2,
                                      item["posted"])
            else:
                self.model.event(*item, slot_cycle=self.cycle - 2)

        # The parser's gap inputs. A bench built before them sees no asks and no doubt.
        if self.gaps and self.gap_ports:
            self.asks_seen = get("event_asks_o")
            self.doubt_seen = get("pair_doubt_o")
        elif self.gaps:
            self.asks_seen = 0
            self.doubt_seen = 0
        if self.written.get("cpl_valid_i") and not get("cpl_ready_o"):
            self.refused += 1

        # Completion handshake
        if self.written.get("cpl_valid_i") and get("cpl_ready_o"):
            if self.packet_index == 0:
                self.packet["posted"] = self.written["cpl_posted_seq_i"]
                self.entered.append((self.cycle + 1, self.packet))
            self.packet_index += 1
            self.cpl_taken = True
            if self.packet_index == len(self.packet["beats"]):
                cpl = self.packet["cpl"]
                if cpl.piece is not None and cpl.final_of_piece:
                    cpl.piece.final_eop_cycle = self.cycle
                self.packet = None

        # Events and tracker ports
        for name, offer_name in (("expire", "expire_offer"), ("flush", "flush_offer")):
            if getattr(self, offer_name) is not None and get(f"{name}_ready_o"):
                setattr(self, offer_name, None)

        self.read_tag = get("entry_read_tag_o")
        self.reserved -= get("release_cells_o")
        if self.reserved < 0:
            self.fail("released more cells than reserved")
        self.sample_writes()

        bits = get("events_o")
        if bits:
            for i, name in enumerate(m.EVENT_BITS):
                if (bits >> (len(m.EVENT_BITS) - 1 - i)) & 1:
                    self.dut_events[name] += 1
        self.cfg_retires += get("cfg_retire_o")
        if self.cfg_retires > self.cfg_issues:
            self.fail("configuration retire with no configuration request outstanding")
        self.sample_crs()
        self.sample_r()
        self.sample_cfg_wr_done()

    def sample_writes(self):
        touched = set()
        for kind in ("rmw", "pick", "retire", "answer"):
            valid, tag, state = unpack_write(self.get(f"{kind}_write_o"), self.tag_bits)
            if not valid:
                continue
            if tag in touched:
                self.fail(f"two state writes to tag {tag}")
            touched.add(tag)
            old = self.state[tag]
            piece = self.model.by_tag.get(tag)
            if kind == "rmw" and (state == m.RETRY or old == m.RETRY and state == m.WAITING):
                if (old, state) not in ((m.WAITING, m.RETRY), (m.RETRY, m.WAITING)):
                    self.fail(f"rmw write {old}->{state} on tag {tag}")
                if piece is None or piece.done or piece.in_retry != (state == m.RETRY):
                    self.fail(f"tag {tag} moved {old}->{state} against the model")
            elif kind == "rmw":
                if old not in (m.WAITING, m.RETRY) or state not in (m.COMPLETE, m.FAILED):
                    self.fail(f"rmw write {old}->{state} on tag {tag}")
                if piece is None or not piece.done:
                    self.fail(f"tag {tag} left WAITING while the model still waits")
                if (state == m.COMPLETE) != (piece.fail is None):
                    self.fail(f"tag {tag} ended {state}, model fail={piece.fail}")
                if (self.barrier and piece.needs_barrier and piece.stamp is not None
                        and ((self.visible - piece.stamp) & 0xFFFF) >= 0x8000):
                    self.barrier_waits += 1
            elif kind == "pick":
                if old not in (m.COMPLETE, m.FAILED) or state != m.STREAMING:
                    self.fail(f"pick write {old}->{state} on tag {tag}")
                if piece is not None and piece.write:
                    self.fail(f"configuration write tag {tag} picked from the ready FIFO")
            else:
                # A configuration write is answered beside the ready FIFO and goes straight from
                # its done state to free or quarantined
                before = (m.COMPLETE, m.FAILED) if kind == "answer" else (m.STREAMING,)
                if old not in before or state not in (m.FREE, m.QUARANTINED):
                    self.fail(f"{kind} write {old}->{state} on tag {tag}")
                if (kind == "answer") != (piece is not None and piece.write):
                    self.fail(f"{kind} write on tag {tag}, configuration write "
                              f"{piece is not None and piece.write}")
                want = m.QUARANTINED if piece.quarantine else m.FREE
                if state != want:
                    self.fail(f"tag {tag} retired to {state}, model wants {want}")
            self.pending_writes.append((kind, tag, state))

    def sample_r(self):
        if not self.get("rd_valid_o"):
            return
        if self.current is None:
            ident = self.get("rd_id_o")
            queue = self.expected.get(ident)
            if not queue:
                self.fail(f"R beat for ID {ident} with no read outstanding")
            piece = queue[0]
            if not piece.done:
                self.fail(f"ID {ident} answered before its piece is done in the model")
            self.current = piece
            self.current_beats = m.expected_beats(piece, self.memory, self.data_bytes,
                                                  self.error_all_ones, self.contained)
            self.current_index = 0
            if self.first_valid_cycle is None:
                self.first_valid_cycle = self.cycle
                # Data may leave only once the posted writes ahead of it are visible
                self.check_barrier_passed(piece, "tag")
        if not self.rd_ready:
            return
        piece = self.current
        resp, lanes, last, tag_end = self.current_beats[self.current_index]
        got_resp = self.get("rd_resp_o")
        got_last = self.get("rd_last_o")
        got_end = self.get("rd_tag_end_o")
        if (got_resp, got_last, got_end) != (resp, int(last), int(tag_end)):
            self.fail(f"piece tag {piece.tag} id {piece.id} beat {self.current_index}: "
                      f"resp/last/tag_end {(got_resp, got_last, got_end)} want "
                      f"{(resp, int(last), int(tag_end))} (fail={piece.fail})")
        if lanes:
            # The raw string read skips the per-bit objects of a LogicArray
            text = self.h("rd_data_o")._handle.get_signal_val_binstr()
            if text.strip("01"):
                self.fail(f"piece tag {piece.tag} beat {self.current_index}: unknown data")
            data = int(text, 2)
            for lane, byte in lanes.items():
                got = (data >> (8 * lane)) & 0xFF
                if got != byte:
                    self.fail(f"piece tag {piece.tag} id {piece.id} addr {piece.addr:#x} size "
                              f"{piece.size} beat {self.current_index} lane {lane}: "
                              f"{got:#04x} want {byte:#04x}")
        self.current_index += 1
        if tag_end:
            self.expected[piece.id].popleft()
            piece.answered = True
            self.answered.append(piece)
            self.outstanding -= 1
            if piece.final_eop_cycle is not None and piece.fail is None:
                self.latencies.append((piece, self.first_valid_cycle - piece.final_eop_cycle))
            self.current = None
            self.first_valid_cycle = None

    def check_barrier_passed(self, piece, what):
        """Fail an answer that starts while the posted number of the cycle before has not
        reached the piece's barrier."""
        if (self.barrier and piece.needs_barrier and piece.stamp is not None
                and not self.contained):
            seen = self.visible_history[-2]
            if ((seen - piece.stamp) & 0xFFFF) >= 0x8000:
                self.fail(f"{what} {piece.tag} answered with visible {seen:#x} before "
                          f"its barrier {piece.stamp:#x}")

    def sample_crs(self):
        """The modelled timer wheel takes each CRS wait, and the modelled device answers each
        re-issue again."""
        if self.get("crs_wait_valid_o"):
            tag = self.get("crs_wait_tag_o")
            self.crs_waits += 1
            self.retry_due.append((self.cycle + self.rng.randint(*self.crs_delay), tag))
        if self.get("crs_reissue_o"):
            tag = self.get("u_reasm.u_rmw.s2_tag_q")
            piece = self.model.by_tag.get(tag)
            if piece is None or piece.done:
                self.fail(f"re-issue of tag {tag}, which is not waiting")
            self.reissues += 1
            piece.completions = m.split_completions(self.rng, piece, self.memory, self.rcb)
            self.send_later(piece, piece.completions)

    def sample_cfg_wr_done(self):
        if not self.get("cfg_wr_done_valid_o"):
            return
        ident = self.get("cfg_wr_done_id_o")
        match = [p for p in self.writes if p.id == ident and not p.answered]
        if not match:
            self.fail(f"cfg_wr_done for ID {ident} with no write outstanding")
        piece = match[0]
        if not piece.done:
            self.fail(f"write on ID {ident} answered before its tag is done in the model")
        if piece.offer_cycle is None:
            piece.offer_cycle = self.cycle
            # The answer is offered the cycle after the write passes its barrier
            self.check_barrier_passed(piece, "write tag")
        if not self.write_ready:
            return
        resp = self.get("cfg_wr_done_resp_o")
        want = m.expected_write_resp(piece, self.error_all_ones, self.contained)
        if resp != want:
            self.fail(f"write tag {piece.tag} ID {ident}: resp {resp}, want {want} "
                      f"(fail={piece.fail})")
        piece.answered = True
        self.answered.append(piece)
        self.outstanding -= 1

    # ------------------------------------------------------------------
    # End-of-test checks

    async def drain(self, max_cycles=200000):
        await self.run(max_cycles, until=lambda env: env.idle())
        await self.run(20)
        self.check_idle()

    def check_idle(self):
        d = self.dut
        free = int(d.free_cells_o.value)
        if free != self.cells:
            self.fail(f"{free} free cells at idle, want {self.cells}")
        if self.reserved != 0:
            self.fail(f"{self.reserved} cells still reserved at idle")
        for name, count in self.model.events.items():
            if self.dut_events[name] != count:
                self.fail(f"event {name}: design counted {self.dut_events[name]}, model {count}")
        cfg_pieces = sum(1 for p in self.answered if p.kind in (m.CFG0, m.CFG1))
        if self.cfg_retires != cfg_pieces:
            self.fail(f"{self.cfg_retires} configuration retires for {cfg_pieces} pieces")
        for ident, queue in self.expected.items():
            if queue:
                self.fail(f"ID {ident} has {len(queue)} pieces unanswered")
