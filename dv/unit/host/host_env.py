"""Testbench pieces for the host front end and register block."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

# Encodings
REQ_MEM, REQ_CFG0, REQ_CFG1, REQ_LOCAL = range(4)
OKAY, EXOKAY, SLVERR, DECERR = range(4)
LOCAL = "local"

# Register map, as sw/include/tcl_rc_regs.h
REG_ID = 0x0000
REG_BUILD0 = 0x0004
REG_BUILD1 = 0x0008
REG_BUILD2 = 0x000C
REG_ECAM_CTRL = 0x0010
REG_ECAM_BASE_LO = 0x0014
REG_ECAM_BASE_HI = 0x0018
REG_DECODE_ERRORS = 0x0020
PORT_BASE = 0x1000
PORT_STRIDE = 0x100
P_WIN0_BASE_LO = 0x00
P_WIN0_BASE_HI = 0x04
P_WIN0_LIMIT_LO = 0x08
P_WIN0_LIMIT_HI = 0x0C
P_WIN1_BASE_LO = 0x10
P_WIN1_BASE_HI = 0x14
P_WIN1_LIMIT_LO = 0x18
P_WIN1_LIMIT_HI = 0x1C
P_CTRL = 0x20
P_REQUESTER_ID = 0x24
P_BUS = 0x28
P_TAG_LIMIT = 0x2C
P_TIMEOUT = 0x30
P_PRESCALER = 0x34
P_CRS_RETRY = 0x38
P_STATUS = 0x40
P_CELLS = 0x44
P_TAGS_OUT = 0x48
P_COUNTER = 0x80
EVENTS = [
    "timeout", "unexpected_cpl", "malformed_cpl", "byte_count_error", "lower_addr_error",
    "rcb_error", "payload_error", "poisoned_cpl", "ur_cpl", "ca_cpl", "crs_cpl", "rx_overflow",
    "decode_error",
]
P_ORDER_WEIGHT = 0x50
P_STATISTIC = 0xC0
STATISTICS = [
    "tx_posted_tlps", "tx_nonposted_tlps", "tx_completion_tlps",
    "rx_posted_tlps", "rx_nonposted_tlps", "rx_completion_tlps",
    "tx_posted_bytes", "tx_nonposted_bytes", "tx_completion_bytes",
    "rx_posted_bytes", "rx_nonposted_bytes", "rx_completion_bytes",
    "write_bursts", "write_responses",
]
STATS_BITS = 34


def stats_word(tx=None, rx=None, burst=0, response=0):
    """Packed traffic pulse of one port: tx and rx are (class, bytes) or None."""
    word = (burst << 1) | response
    if rx is not None:
        word |= (1 << 17) | (rx[0] << 15) | (rx[1] << 2)
    if tx is not None:
        word |= (1 << 33) | (tx[0] << 31) | (tx[1] << 18)
    return word


def port_reg(port, offset):
    return PORT_BASE + PORT_STRIDE * port + offset


class Build:
    def __init__(self, dut):
        self.ports = len(dut.rd_req_valid_o)
        self.data_bits = len(dut.s_axi_rdata)
        self.id_bits = len(dut.s_axi_arid)
        self.req_bits = self.id_bits + 64 + 16
        self.beat_bits = self.id_bits + self.data_bits + 4
        self.status_bits = 39
        self.event_bits = len(EVENTS)
        self.look_bits = min(self.id_bits, 8)
        self.strb_bits = self.data_bits // 8
        self.wr_req_bits = self.id_bits + 64 + 15
        self.wr_data_bits = self.data_bits + self.strb_bits + 1
        self.wr_resp_bits = self.id_bits + 3


class Ar:
    """One host read with its expected target."""

    def __init__(self, arid, addr, length, size=2, burst=1, flush=0):
        self.id = arid
        self.addr = addr
        self.len = length
        self.size = size
        self.burst = burst
        self.flush = flush
        self.target = None
        self.kind = None
        self.resp = OKAY
        self.ones = False


class Aw:
    """One host write with its beats and its expected target."""

    serial = 0

    def __init__(self, awid, addr, length, size=None, burst=1, strb=None):
        self.id = awid
        self.addr = addr
        self.len = length
        self.size = size
        self.burst = burst
        Aw.serial += 1
        self.serial = Aw.serial
        self.beats = []
        for beat in range(length + 1):
            data = (self.serial << 16) | (beat << 4) | 0xA
            self.beats.append((data, strb))
        self.target = None
        self.kind = None
        self.resp = OKAY
        self.rule = None
        self.counted = False
        self.handed = False
        self.w_sent = 0
        self.w_taken = 0
        self.b_seen = False
        self.accepted = False
        self.port_b = False
        self.flush = 0


class Decoder:
    """Address map model, fed with the same register writes as the design."""

    def __init__(self, ports):
        self.ports = ports
        self.ecam_enable = 0
        self.ecam_base = 0
        self.win = [[(0, 0xFFF, 0), (0, 0xFFF, 0)] for _ in range(ports)]
        self.bus = [(0, 0) for _ in range(ports)]
        self.all_ones = [0] * ports
        self.contained = [0] * ports

    def decode(self, ar):
        if self.ecam_enable and (ar.addr >> 28) == (self.ecam_base >> 28):
            if ar.len != 0 or ar.size > 2 or ar.flush:
                return LOCAL, REQ_LOCAL, SLVERR
            bus = (ar.addr >> 20) & 0xFF
            for port in range(self.ports):
                secondary, subordinate = self.bus[port]
                if secondary != 0 and secondary <= bus <= subordinate:
                    return port, (REQ_CFG0 if bus == secondary else REQ_CFG1), OKAY
            return LOCAL, REQ_LOCAL, DECERR
        for port in range(self.ports):
            for base, limit, enable in self.win[port]:
                if enable and base <= ar.addr <= limit:
                    return port, REQ_MEM, OKAY
        return LOCAL, REQ_LOCAL, DECERR

    def decode_read(self, ar):
        """Target of a read, with a contained port answered locally."""
        target, kind, resp = self.decode(ar)
        ar.ones = False
        if target != LOCAL and self.contained[target]:
            ar.ones = True
            return LOCAL, REQ_LOCAL, OKAY if self.all_ones[target] else SLVERR
        return target, kind, resp

    def decode_write(self, aw, strb_bits):
        """Target, kind, response, per-ID rule target and whether DECODE_ERRORS counts it."""
        aw.flush = 0
        target, kind, resp = self.decode(aw)
        if target == LOCAL:
            return LOCAL, REQ_LOCAL, resp, LOCAL, True
        if kind != REQ_MEM:
            strb = aw.beats[0][1]
            if strb is None:
                strb = (1 << strb_bits) - 1
            lane = (aw.addr % strb_bits) & ~3
            if strb & ~(0xF << lane):
                return LOCAL, REQ_LOCAL, SLVERR, LOCAL, True
        if self.contained[target]:
            return LOCAL, REQ_LOCAL, SLVERR, LOCAL, False
        return target, kind, OKAY, (target, kind != REQ_MEM), False


def beat_data(port, tag_serial, tag_beat, tag_end, addr, burst_beat):
    """Port model payload: enough to find the port, tag and beat again on R."""
    return ((port + 1) | (tag_serial << 8) | (tag_beat << 24) | (tag_end << 33)
            | ((addr & 0xFFFFFFFF) << 40) | (burst_beat << 72))


def split_data(data):
    return {
        "port": (data & 0xFF) - 1,
        "tag": (data >> 8) & 0xFFFF,
        "tag_beat": (data >> 24) & 0x1FF,
        "tag_end": (data >> 33) & 1,
        "addr": (data >> 40) & 0xFFFFFFFF,
        "burst_beat": (data >> 72) & 0x1FF,
    }


class PortModel:
    """One root port as the front end sees it: takes reads, answers them as tags."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.rng = random.Random(env.seed * 31 + port)
        self.ready_chance = 1.0
        self.valid_chance = 1.0
        self.max_tag_beats = 4
        self.hold = False
        self.urgent = 0
        self.taken = []
        self.accept_cycles = []
        self.pending = collections.deque()
        self.tags = collections.deque()
        self.tag_serial = 0
        self.req_ready = 0
        self.valid = 0
        self.beat = 0
        self.current = None
        self.tag_log = []

    def queue_tags(self, req):
        beats = req["len"] + 1
        done = 0
        while done < beats:
            size = min(beats - done, self.rng.randint(1, self.max_tag_beats))
            serial = self.tag_serial
            self.tag_serial += 1
            self.tags.append((req, serial, done, size))
            done += size

    def drive(self, fired_req, fired_beat):
        if fired_beat:
            assert self.current is not None, f"port {self.port} beat taken with none offered, cycle {self.env.cycle}"
            self.current[4] += 1
            if self.current[4] == self.current[3]:
                self.tag_log.append((self.port, self.current[1]))
                self.current = None
        self.req_ready = 1 if self.rng.random() < self.ready_chance else 0
        if not self.hold:
            while self.pending:
                self.queue_tags(self.pending.popleft())
        if self.current is None and self.tags and not self.hold:
            req, serial, first, size = self.tags.popleft()
            self.current = [req, serial, first, size, 0]
        if self.current is not None and (self.valid or self.rng.random() < self.valid_chance):
            req, serial, first, size, index = self.current
            burst_beat = first + index
            tag_end = int(index == size - 1)
            data = beat_data(self.port, serial, index, tag_end, req["addr"], burst_beat)
            last = int(burst_beat == req["len"])
            self.valid = 1
            self.beat = self.env.pack_beat(req["id"], data, OKAY, last, tag_end)
        else:
            self.valid = 0

    def take(self, req, cycle):
        self.taken.append(req)
        self.accept_cycles.append(cycle)
        self.pending.append(req)


class PortWriteModel:
    """Write side of one root port: takes AW and W, posted B soon, configuration B late."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.rng = random.Random(env.seed * 53 + port)
        self.req_ready_chance = 1.0
        self.data_ready_chance = 1.0
        self.hold = False
        self.req_ready = 0
        self.data_ready = 0
        self.bursts = collections.deque()
        self.posted_b = collections.deque()
        self.config_b = collections.deque()
        self.b_current = None
        self.b_value = 0
        self.taken = []
        self.take_cycles = []
        self.cfg_delay = (20, 60)

    def drive(self, fired_b):
        if fired_b:
            self.b_current = None
        cycle = self.env.cycle
        self.req_ready = int(not self.hold and self.rng.random() < self.req_ready_chance)
        self.data_ready = int(self.rng.random() < self.data_ready_chance)
        if self.b_current is None:
            ready = [queue for queue in (self.config_b, self.posted_b)
                     if queue and queue[0][0] <= cycle]
            if ready:
                self.b_current = self.rng.choice(ready).popleft()[1]
        if self.b_current is not None:
            aw, ecam = self.b_current
            self.b_value = (aw.id << 3) | (aw.resp << 1) | int(ecam)
        return int(self.b_current is not None)

    def take_req(self, aw, req):
        self.taken.append(aw)
        self.take_cycles.append(self.env.cycle)
        self.bursts.append([aw, 0, req])

    def take_data(self, data, strb, last):
        env = self.env
        if not self.bursts:
            env.error(f"port {self.port} got a W beat with no burst")
            return
        burst = self.bursts[0]
        aw, index, req = burst
        want_data, want_strb = aw.beats[index]
        if want_strb is None:
            want_strb = (1 << env.build.strb_bits) - 1
        if data != want_data or strb != want_strb or last != int(index == aw.len):
            env.error(f"port {self.port} W beat {index} of write {aw.serial}: data {data:#x} "
                      f"strb {strb:#x} last {last}, want {want_data:#x} {want_strb:#x}")
        aw.w_taken += 1
        burst[1] += 1
        if burst[1] == aw.len + 1:
            self.bursts.popleft()
            if aw.kind == REQ_MEM:
                self.posted_b.append((env.cycle + self.rng.randint(1, 4), (aw, False)))
            else:
                delay = self.rng.randint(*self.cfg_delay)
                self.config_b.append((env.cycle + delay, (aw, True)))


class HostEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.build = Build(dut)
        self.ports = [PortModel(self, port) for port in range(self.build.ports)]
        self.decoder = Decoder(self.build.ports)
        self.cycle = 0
        self.ar_queue = collections.deque()
        self.ar_current = None
        self.ar_valid_chance = 1.0
        self.ar_fired = False
        self.ar_accept = []
        self.r_ready_chance = 1.0
        self.r_ready = 0
        self.r_beats = []
        self.expected = collections.defaultdict(collections.deque)
        self.burst_beat = collections.defaultdict(int)
        self.rlast_cycles = collections.defaultdict(list)
        self.errors = []
        self.fired_req = [False] * self.build.ports
        self.fired_beat = [False] * self.build.ports
        self.r_valid_cycles = []
        self.prev_beat = None
        self.event_pulses = [collections.deque() for _ in range(self.build.ports)]
        self.stats_pulses = [collections.deque() for _ in range(self.build.ports)]
        self.events_manual = False
        self.status = [0] * self.build.ports
        self.running = False
        self.wports = [PortWriteModel(self, port) for port in range(self.build.ports)]
        self.aw_queue = collections.deque()
        self.aw_current = None
        self.aw_fired = False
        self.aw_valid_chance = 1.0
        self.w_queue = collections.deque()
        self.w_current = None
        self.w_fired = False
        self.w_valid_chance = 1.0
        self.w_lead = True
        self.b_ready_chance = 1.0
        self.b_ready = 0
        self.writes = []
        self.wexpected = collections.defaultdict(collections.deque)
        self.b_log = []
        self.fired_wreq = [False] * self.build.ports
        self.fired_wdata = [False] * self.build.ports
        self.fired_wresp = [False] * self.build.ports
        self.counted_errors = 0

    # Packing, as the packed structs lay out their fields
    def pack_beat(self, arid, data, resp, last, tag_end):
        return (arid << (self.build.data_bits + 4)) | (data << 4) | (resp << 2) | (last << 1) | tag_end

    def unpack_req(self, value):
        return {
            "kind": value & 3,
            "flush": (value >> 2) & 1,
            "burst": (value >> 3) & 3,
            "size": (value >> 5) & 7,
            "len": (value >> 8) & 0xFF,
            "addr": (value >> 16) & ((1 << 64) - 1),
            "id": value >> 80,
        }

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        for name in ("s_axi_awid", "s_axi_awaddr", "s_axi_awlen", "s_axi_awsize",
                     "s_axi_awburst", "s_axi_awvalid", "s_axi_wdata", "s_axi_wstrb",
                     "s_axi_wlast", "s_axi_wvalid", "s_axi_bready", "s_axi_arid",
                     "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst",
                     "s_axi_aruser", "s_axi_arvalid", "s_axi_rready", "apb_paddr", "apb_pprot",
                     "apb_psel", "apb_penable", "apb_pwrite", "apb_pwdata", "apb_pstrb",
                     "rd_req_ready_i", "rd_valid_i", "rd_beat_i", "rd_urgent_i", "status_i",
                     "events_i", "stats_i", "wr_req_ready_i", "wr_data_ready_i", "wr_resp_valid_i",
                     "wr_resp_i", "contained_i"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 2, unit="ns").start(start_high=False)
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        await self.check_reset_readies()
        dut.rst_ni.value = 1
        if not self.running:
            self.running = True
            cocotb.start_soon(self.loop())
        await RisingEdge(dut.clk_i)

    async def check_reset_readies(self):
        await ReadOnly()
        dut = self.dut
        for name in ("s_axi_arready", "s_axi_awready", "s_axi_wready", "apb_pready",
                     "s_axi_rvalid", "s_axi_bvalid", "rd_req_valid_o", "wr_req_valid_o",
                     "wr_data_valid_o"):
            if int(getattr(dut, name).value) != 0:
                self.error(f"{name} high in reset")
        await RisingEdge(dut.clk_i)

    async def reset(self):
        """Reset in the middle of whatever runs; models drop their state."""
        self.dut.rst_ni.value = 0
        self.ar_fired = False
        self.fired_req = [False] * self.build.ports
        self.fired_beat = [False] * self.build.ports
        self.ar_queue.clear()
        self.ar_current = None
        self.expected.clear()
        self.burst_beat.clear()
        self.prev_beat = None
        for model in self.ports:
            model.pending.clear()
            model.tags.clear()
            model.current = None
            model.valid = 0
        self.clear_writes()
        self.decoder = Decoder(self.build.ports)
        await RisingEdge(self.dut.clk_i)
        await self.check_reset_readies()
        self.dut.rst_ni.value = 1

    def clear_writes(self):
        self.aw_queue.clear()
        self.aw_current = None
        self.aw_fired = False
        self.w_queue.clear()
        self.w_current = None
        self.w_fired = False
        self.writes = []
        self.wexpected.clear()
        self.fired_wreq = [False] * self.build.ports
        self.fired_wdata = [False] * self.build.ports
        self.fired_wresp = [False] * self.build.ports
        for model in self.wports:
            model.bursts.clear()
            model.posted_b.clear()
            model.config_b.clear()
            model.b_current = None

    def send(self, ar):
        ar.target, ar.kind, ar.resp = self.decoder.decode_read(ar)
        if ar.target == LOCAL and not ar.ones:
            self.counted_errors += 1
        self.ar_queue.append(ar)
        self.expected[ar.id].append(ar)
        return ar

    def send_write(self, aw, port_resp=OKAY):
        if aw.size is None:
            aw.size = (self.build.data_bits // 8).bit_length() - 1
        aw.target, aw.kind, aw.resp, aw.rule, aw.counted = self.decoder.decode_write(
            aw, self.build.strb_bits)
        if aw.target != LOCAL:
            aw.resp = port_resp
        if aw.counted:
            self.counted_errors += 1
        self.aw_queue.append(aw)
        for beat in range(aw.len + 1):
            self.w_queue.append((aw, beat))
        self.writes.append(aw)
        self.wexpected[aw.id].append(aw)
        return aw

    async def loop(self):
        dut = self.dut
        build = self.build
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if not int(dut.rst_ni.value):
                self.ar_current = None
                self.ar_fired = False
                self.fired_req = [False] * build.ports
                self.fired_beat = [False] * build.ports
                self.clear_writes()
                continue

            # AR
            if self.ar_fired:
                self.ar_accept.append((self.cycle, self.ar_current))
                self.ar_current = None
            if self.ar_current is None and self.ar_queue and self.rng.random() < self.ar_valid_chance:
                self.ar_current = self.ar_queue.popleft()
            ar = self.ar_current
            if ar is not None:
                dut.s_axi_arid.value = ar.id
                dut.s_axi_araddr.value = ar.addr
                dut.s_axi_arlen.value = ar.len
                dut.s_axi_arsize.value = ar.size
                dut.s_axi_arburst.value = ar.burst
                dut.s_axi_aruser.value = ar.flush
            dut.s_axi_arvalid.value = int(ar is not None)

            # R ready
            self.r_ready = 1 if self.rng.random() < self.r_ready_chance else 0
            dut.s_axi_rready.value = self.r_ready

            self.drive_writes()

            # Ports
            ready = valid = urgent = beats = 0
            for model in self.ports:
                model.drive(self.fired_req[model.port], self.fired_beat[model.port])
                ready |= model.req_ready << model.port
                valid |= model.valid << model.port
                urgent |= model.urgent << model.port
                beats |= model.beat << (model.port * build.beat_bits)
            dut.rd_req_ready_i.value = ready
            dut.rd_valid_i.value = valid
            dut.rd_urgent_i.value = urgent
            dut.rd_beat_i.value = beats
            status = events = stats = 0
            for port in range(build.ports):
                status |= self.status[port] << (port * build.status_bits)
                if self.stats_pulses[port]:
                    stats |= self.stats_pulses[port].popleft() << (port * STATS_BITS)
                if self.event_pulses[port]:
                    events |= self.event_pulses[port].popleft() << (port * build.event_bits)
            dut.status_i.value = status
            dut.stats_i.value = stats
            if not self.events_manual:
                dut.events_i.value = events

            await ReadOnly()
            self.sample()

    def sample(self):
        dut = self.dut
        build = self.build
        if not int(dut.rst_ni.value):
            self.ar_fired = False
            self.fired_req = [False] * build.ports
            self.fired_beat = [False] * build.ports
            self.aw_fired = False
            self.w_fired = False
            self.fired_wreq = [False] * build.ports
            self.fired_wdata = [False] * build.ports
            self.fired_wresp = [False] * build.ports
            return
        self.ar_fired = self.ar_current is not None and int(dut.s_axi_arready.value) == 1
        req_valid = int(dut.rd_req_valid_o.value)
        req_bits = dut.rd_req_o.value.to_unsigned()
        rd_ready = int(dut.rd_ready_o.value)
        for model in self.ports:
            port = model.port
            fire = (req_valid >> port) & 1 and model.req_ready
            self.fired_req[port] = bool(fire)
            if fire:
                value = (req_bits >> (port * build.req_bits)) & ((1 << build.req_bits) - 1)
                req = self.unpack_req(value)
                model.take(req, self.cycle)
                self.check_port_req(port, req)
            self.fired_beat[port] = bool(model.valid and (rd_ready >> port) & 1)
        self.sample_writes()
        rvalid = int(dut.s_axi_rvalid.value)
        if rvalid:
            self.r_valid_cycles.append(self.cycle)
        if rvalid and self.r_ready:
            self.check_r(int(dut.s_axi_rid.value), dut.s_axi_rdata.value.to_unsigned(),
                         int(dut.s_axi_rresp.value), int(dut.s_axi_rlast.value))

    def drive_writes(self):
        dut = self.dut
        build = self.build

        # AW
        if self.aw_fired:
            self.aw_current = None
        if self.aw_current is None and self.aw_queue and self.rng.random() < self.aw_valid_chance:
            self.aw_current = self.aw_queue.popleft()
        aw = self.aw_current
        if aw is not None:
            dut.s_axi_awid.value = aw.id
            dut.s_axi_awaddr.value = aw.addr
            dut.s_axi_awlen.value = aw.len
            dut.s_axi_awsize.value = aw.size
            dut.s_axi_awburst.value = aw.burst
        dut.s_axi_awvalid.value = int(aw is not None)

        # W, which may run ahead of its AW unless w_lead is off
        if self.w_fired:
            self.w_current = None
        if self.w_current is None and self.w_queue and self.rng.random() < self.w_valid_chance:
            head = self.w_queue[0][0]
            if self.w_lead or head.accepted:
                self.w_current = self.w_queue.popleft()
        if self.w_current is not None:
            aw, beat = self.w_current
            data, strb = aw.beats[beat]
            if strb is None:
                strb = (1 << build.strb_bits) - 1
            dut.s_axi_wdata.value = data
            dut.s_axi_wstrb.value = strb
            dut.s_axi_wlast.value = int(beat == aw.len)
        dut.s_axi_wvalid.value = int(self.w_current is not None)

        self.b_ready = 1 if self.rng.random() < self.b_ready_chance else 0
        dut.s_axi_bready.value = self.b_ready

        # Port write sides
        req_ready = data_ready = resp_valid = resp = 0
        for model in self.wports:
            valid = model.drive(self.fired_wresp[model.port])
            req_ready |= model.req_ready << model.port
            data_ready |= model.data_ready << model.port
            resp_valid |= valid << model.port
            resp |= model.b_value << (model.port * build.wr_resp_bits)
        dut.wr_req_ready_i.value = req_ready
        dut.wr_data_ready_i.value = data_ready
        dut.wr_resp_valid_i.value = resp_valid
        dut.wr_resp_i.value = resp
        contained = 0
        for port in range(build.ports):
            contained |= self.decoder.contained[port] << port
        dut.contained_i.value = contained

    def sample_writes(self):
        dut = self.dut
        build = self.build
        self.aw_fired = self.aw_current is not None and int(dut.s_axi_awready.value) == 1
        if self.aw_fired:
            self.aw_current.accepted = True
        self.w_fired = self.w_current is not None and int(dut.s_axi_wready.value) == 1
        if self.w_fired:
            aw, beat = self.w_current
            aw.w_sent += 1
        req_valid = int(dut.wr_req_valid_o.value)
        req_bits = dut.wr_req_o.value.to_unsigned()
        data_valid = int(dut.wr_data_valid_o.value)
        data_bits = dut.wr_data_o.value.to_unsigned()
        resp_ready = int(dut.wr_resp_ready_o.value)
        for model in self.wports:
            port = model.port
            fire = bool((req_valid >> port) & 1 and model.req_ready)
            self.fired_wreq[port] = fire
            if fire:
                value = (req_bits >> (port * build.wr_req_bits)) & ((1 << build.wr_req_bits) - 1)
                self.check_wr_req(model, value)
            fire = bool((data_valid >> port) & 1 and model.data_ready)
            self.fired_wdata[port] = fire
            if fire:
                value = (data_bits >> (port * build.wr_data_bits)) & ((1 << build.wr_data_bits) - 1)
                model.take_data(value >> (build.strb_bits + 1),
                                (value >> 1) & ((1 << build.strb_bits) - 1), value & 1)
            self.fired_wresp[port] = bool(model.b_current is not None and (resp_ready >> port) & 1)
            if self.fired_wresp[port]:
                model.b_current[0].port_b = True
        if int(dut.s_axi_bvalid.value) and self.b_ready:
            self.check_b(int(dut.s_axi_bid.value), int(dut.s_axi_bresp.value))

    def check_wr_req(self, model, value):
        port = model.port
        req = {
            "kind": value & 3,
            "burst": (value >> 2) & 3,
            "size": (value >> 4) & 7,
            "len": (value >> 7) & 0xFF,
            "addr": (value >> 15) & ((1 << 64) - 1),
            "id": value >> 79,
        }
        match = None
        for aw in self.writes:
            if aw.handed:
                continue
            aw.handed = True
            if aw.target != LOCAL:
                match = aw
                break
        if match is None or match.target != port:
            self.error(f"port {port} took write {req}, expected "
                       f"{None if match is None else (match.serial, match.target)}")
            return
        for field in ("id", "addr", "len", "size", "burst", "kind"):
            if req[field] != getattr(match, field):
                self.error(f"port {port} write {match.serial} {field}={req[field]:#x}, "
                           f"want {getattr(match, field):#x}")
        for earlier in self.wexpected[match.id]:
            if earlier is match:
                break
            if earlier.rule != match.rule:
                self.error(f"write {match.serial} of ID {match.id:#x} to {match.rule} while "
                           f"write {earlier.serial} waits for B at {earlier.rule}")
        model.take_req(match, req)

    def check_b(self, bid, resp):
        if not self.wexpected[bid]:
            self.error(f"B for ID {bid:#x} with no write open")
            return
        aw = self.wexpected[bid].popleft()
        aw.b_seen = True
        self.b_log.append((self.cycle, aw))
        if resp != aw.resp:
            self.error(f"B of write {aw.serial} ID {bid:#x} resp {resp}, want {aw.resp}")
        if aw.target == LOCAL:
            aw.handed = True
            if aw.w_sent != aw.len + 1:
                self.error(f"local B of write {aw.serial} after {aw.w_sent} of {aw.len + 1} W beats")
        elif not getattr(aw, "port_b", False):
            self.error(f"B of write {aw.serial} before its port answered")

    def outstanding_targets(self, arid):
        """Targets of reads of this ID that were sent but have not seen RLAST."""
        targets = set()
        for ar in self.expected[arid]:
            if getattr(ar, "sent", False):
                targets.add(ar.target)
        return targets

    def check_port_req(self, port, req):
        ids = [i for i in self.expected if self.expected[i]]
        match = None
        for arid in ids:
            for ar in self.expected[arid]:
                if not getattr(ar, "sent", False):
                    if ar.id == req["id"] and ar.addr == req["addr"] and ar.target == port:
                        match = ar
                    break
            if match:
                break
        if match is None:
            self.error(f"port {port} got an unexpected read {req}")
            return
        for field in ("len", "size", "burst", "flush", "kind"):
            want = match.kind if field == "kind" else getattr(match, field)
            if req[field] != want:
                self.error(f"port {port} read {field}={req[field]} expected {want}")
        others = self.outstanding_targets(match.id) - {port}
        if others:
            self.error(f"ID {match.id:#x} sent to port {port} while outstanding at {others}")
        match.sent = True

    def check_r(self, rid, data, resp, last):
        beat = split_data(data)
        if not self.expected[rid]:
            self.error(f"R beat for ID {rid:#x} with nothing expected")
            return
        ar = self.expected[rid][0]
        index = self.burst_beat[rid]
        self.r_beats.append((self.cycle, rid, beat, resp, last))

        # Whole tags on R
        prev = self.prev_beat
        if prev is not None and not prev["end"]:
            if prev["source"] != ar.target or prev["id"] != rid or (
                    ar.target != LOCAL and prev["tag"] != beat["tag"]):
                self.error(f"R switched inside a tag: {prev} then ID {rid:#x} target {ar.target}")

        if ar.target == LOCAL:
            want = (1 << self.build.data_bits) - 1 if ar.ones else 0
            if data != want or resp != ar.resp:
                self.error(f"local beat ID {rid:#x} data {data:#x} resp {resp} expected {ar.resp}"
                           f" {'all-ones' if ar.ones else 'zero'}")
            tag_end = last
            ar.sent = True
            self.prev_beat = {"source": LOCAL, "id": rid, "tag": None, "end": bool(last)}
        else:
            if beat["port"] != ar.target or beat["addr"] != ar.addr & 0xFFFFFFFF or beat["burst_beat"] != index:
                self.error(f"R beat ID {rid:#x} from {beat} expected port {ar.target} addr {ar.addr:#x} beat {index}")
            if resp != OKAY:
                self.error(f"R beat resp {resp} expected OKAY")
            tag_end = beat["tag_end"]
            self.prev_beat = {"source": ar.target, "id": rid, "tag": beat["tag"], "end": bool(tag_end)}
        if last != int(index == ar.len):
            self.error(f"RLAST {last} on beat {index} of a {ar.len + 1}-beat read, ID {rid:#x}")
        if last or index == ar.len:
            self.expected[rid].popleft()
            self.burst_beat[rid] = 0
            self.rlast_cycles[rid].append(self.cycle)
        else:
            self.burst_beat[rid] = index + 1

    def idle(self):
        return (not self.ar_queue and self.ar_current is None
                and not any(self.expected[i] for i in self.expected)
                and not self.aw_queue and self.aw_current is None and not self.w_queue
                and self.w_current is None
                and not any(self.wexpected[i] for i in self.wexpected))

    async def drain(self, limit=20000):
        for _ in range(limit):
            if self.idle():
                return
            await RisingEdge(self.dut.clk_i)
        left = {hex(i): len(q) for i, q in self.expected.items() if q}
        wleft = {hex(i): len(q) for i, q in self.wexpected.items() if q}
        self.error(f"reads {left} and writes {wleft} still open after {limit} cycles")

    # APB, zero wait states expected
    async def apb(self, addr, write=False, data=0, strb=0xF):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.apb_paddr.value = addr
        dut.apb_pwrite.value = int(write)
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strb if write else 0
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        await RisingEdge(dut.clk_i)
        dut.apb_penable.value = 1
        for wait in range(4):
            await ReadOnly()
            if int(dut.apb_pready.value):
                rdata = int(dut.apb_prdata.value)
                slverr = int(dut.apb_pslverr.value)
                break
            await RisingEdge(dut.clk_i)
        else:
            self.error(f"APB access to {addr:#06x} never completed")
            rdata, slverr = 0, 1
        await RisingEdge(dut.clk_i)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return rdata, slverr

    async def write(self, addr, data, strb=0xF):
        _, slverr = await self.apb(addr, True, data, strb)
        self.track_write(addr, data, strb)
        return slverr

    async def read(self, addr):
        return await self.apb(addr)

    def track_write(self, addr, data, strb):
        """Keep the decode model in step with the registers the design decodes from."""
        mask = 0
        for lane in range(4):
            if (strb >> lane) & 1:
                mask |= 0xFF << (8 * lane)
        dec = self.decoder

        def merge(old, keep_mask):
            return (old & ~(mask & keep_mask)) | (data & mask & keep_mask)

        if addr == REG_ECAM_CTRL:
            dec.ecam_enable = merge(dec.ecam_enable, 1) & 1
        elif addr == REG_ECAM_BASE_LO:
            low = merge(dec.ecam_base & 0xFFFFFFFF, 0xF0000000)
            dec.ecam_base = (dec.ecam_base & ~0xFFFFFFFF) | low
        elif addr == REG_ECAM_BASE_HI:
            high = merge(dec.ecam_base >> 32, 0xFFFFFFFF)
            dec.ecam_base = (high << 32) | (dec.ecam_base & 0xFFFFFFFF)
        elif PORT_BASE <= addr < PORT_BASE + PORT_STRIDE * self.build.ports:
            port = (addr - PORT_BASE) // PORT_STRIDE
            offset = (addr - PORT_BASE) % PORT_STRIDE
            if offset < 0x20:
                window = offset // 0x10
                base, limit, enable = dec.win[port][window]
                value = base if (offset % 0x10) < 8 else limit
                if offset % 8 == 0:
                    low = merge(value & 0xFFFFFFFF, 0xFFFFF000)
                    value = (value & ~0xFFFFFFFF) | low
                else:
                    value = (merge(value >> 32, 0xFFFFFFFF) << 32) | (value & 0xFFFFFFFF)
                if (offset % 0x10) < 8:
                    base = value
                else:
                    limit = value | 0xFFF
                dec.win[port][window] = (base, limit, enable)
            elif offset == P_CTRL:
                for window in range(2):
                    base, limit, enable = dec.win[port][window]
                    if strb & 1:
                        enable = (data >> window) & 1
                    dec.win[port][window] = (base, limit, enable)
                if strb & 1:
                    dec.all_ones[port] = (data >> 4) & 1
            elif offset == P_BUS:
                secondary, subordinate = dec.bus[port]
                if strb & 1:
                    secondary = data & 0xFF
                if strb & 2:
                    subordinate = (data >> 8) & 0xFF
                dec.bus[port] = (secondary, subordinate)

    async def set_window(self, port, window, base, limit):
        stride = 0x10 * window
        await self.write(port_reg(port, P_WIN0_BASE_LO + stride), base & 0xFFFFFFFF)
        await self.write(port_reg(port, P_WIN0_BASE_HI + stride), base >> 32)
        await self.write(port_reg(port, P_WIN0_LIMIT_LO + stride), limit & 0xFFFFFFFF)
        await self.write(port_reg(port, P_WIN0_LIMIT_HI + stride), limit >> 32)

    async def set_ctrl(self, port, value):
        await self.write(port_reg(port, P_CTRL), value)

    async def set_ecam(self, base, enable=1):
        await self.write(REG_ECAM_BASE_LO, base & 0xFFFFFFFF)
        await self.write(REG_ECAM_BASE_HI, base >> 32)
        await self.write(REG_ECAM_CTRL, enable)

    async def standard_map(self):
        """Two windows per port, bus ranges on every port but the last, ECAM enabled."""
        ports = self.build.ports
        for port in range(ports):
            await self.set_window(port, 0, 0x1_0000_0000 + port * 0x1000_0000,
                                  0x1_0000_0000 + port * 0x1000_0000 + 0x0FFF_FFFF)
            await self.set_window(port, 1, 0x8000_0000_0000 + (port << 36),
                                  0x8000_0000_0000 + (port << 36) + 0x3FFF)
            await self.set_ctrl(port, 0x203)
        bus = 1
        for port in range(ports - 1 if ports > 1 else ports):
            width = 1 + port % 3
            await self.write(port_reg(port, P_BUS), bus | ((bus + width - 1) << 8))
            bus += width
        await self.set_ecam(0xE000_0000)

    def finish(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"
