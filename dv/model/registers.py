"""Register block: address map, write side effects on the settings, and predicted read values."""

from collections import defaultdict

from .config import Window
from .peer import PEER_CONNECTED
from .errors import (CONTAIN_CTRL, CONTAIN_STATUS, COUNTER_KIND, ERR_COUNT_BASE, ERR_STATUS,
                     ERROR_BLOCK_BASE, ERROR_BLOCK_STRIDE, KIND, STATE_RUNNING, error_register)

ID_VALUE = 0x5443_5243
DMA_SLOTS = 32

GLOBAL_ID = 0x000
GLOBAL_BUILD0 = 0x004
GLOBAL_BUILD1 = 0x008
GLOBAL_BUILD2 = 0x00C
GLOBAL_ECAM_CTRL = 0x010
GLOBAL_ECAM_BASE_LO = 0x014
GLOBAL_ECAM_BASE_HI = 0x018
GLOBAL_DECODE_ERRORS = 0x020
GLOBAL_DMA_CTRL = 0x040
GLOBAL_DMA_BASE_LO = 0x044
GLOBAL_DMA_BASE_HI = 0x048
GLOBAL_DMA_LIMIT_LO = 0x04C
GLOBAL_DMA_LIMIT_HI = 0x050
GLOBAL_MSI_BASE_LO = 0x054
GLOBAL_MSI_BASE_HI = 0x058
GLOBAL_MSI_LIMIT_LO = 0x05C
GLOBAL_MSI_LIMIT_HI = 0x060
DMA_CTRL_RESET = 0x401
DMA_CTRL_MASK = 0xF07

# The two host windows of the inbound path: (base lo, base hi, limit lo, limit hi) at reset
HOST_WINDOWS = {
    GLOBAL_DMA_BASE_LO: (0, 0, 0xFFFF_FFFF, 0xFFFF_FFFF),
    GLOBAL_MSI_BASE_LO: (0, 0, 0x0000_0FFF, 0),
}

PEER_BASE = 0x2000
PEER_ENABLE = 0x00
PEER_WEIGHT = 0x20

PORT_BASE = 0x1000
PORT_STRIDE = 0x100
WIN_BASE_LO = 0x00
WIN_BASE_HI = 0x04
WIN_LIMIT_LO = 0x08
WIN_LIMIT_HI = 0x0C
WIN_STRIDE = 0x10
CTRL = 0x20
REQUESTER_ID = 0x24
BUS = 0x28
TAG_LIMIT = 0x2C
TIMEOUT = 0x30
PRESCALER = 0x34
CRS_RETRY = 0x38
STATUS = 0x40
CELLS = 0x44
TAGS_OUT = 0x48
ORDER_WEIGHT = 0x50
ORDER_WEIGHT_MASK = 0x0F0F
ORDER_WEIGHT_RESET = 0x0101
DMA_WEIGHT = 0x60
DMA_WEIGHT_MASK = 0xF
DMA_WEIGHT_RESET = 0x1

COUNTERS = ("timeout", "unexpected", "malformed", "byte_count", "lower_addr", "rcb", "payload",
            "poisoned", "ur", "ca", "crs", "rx_overflow", "decode_error")
COUNTER_BASE = 0x80

# Traffic counters: TLPs and payload bytes by class and direction, then the write engine's
# bursts and responses
STATISTICS = ("tx_posted_tlps", "tx_nonposted_tlps", "tx_completion_tlps",
              "rx_posted_tlps", "rx_nonposted_tlps", "rx_completion_tlps",
              "tx_posted_bytes", "tx_nonposted_bytes", "tx_completion_bytes",
              "rx_posted_bytes", "rx_nonposted_bytes", "rx_completion_bytes",
              "write_bursts", "write_responses")
STATISTIC_BASE = 0xC0
CLASSES = ("posted", "nonposted", "completion")

CTRL_WIN0_EN = 1 << 0
CTRL_WIN1_EN = 1 << 1
CTRL_RCB_128 = 1 << 2
CTRL_TEN_BIT_TAGS = 1 << 3
CTRL_ERROR_ALL_ONES = 1 << 4
CTRL_CRS_VISIBLE = 1 << 5
CTRL_MRRS_SHIFT = 8
CTRL_MPS_SHIFT = 12
CTRL_RW_MASK = 0x3F | (0x7 << CTRL_MRRS_SHIFT) | (0x7 << CTRL_MPS_SHIFT)

MASK32 = 0xFFFF_FFFF


def port_register(port, offset):
    return PORT_BASE + PORT_STRIDE * port + offset


def peer_enable_register(source):
    return PEER_BASE + PEER_ENABLE + 4 * source


def peer_weight_register(egress):
    return PEER_BASE + PEER_WEIGHT + 4 * egress


def counter_register(port, name):
    return port_register(port, COUNTER_BASE + 4 * COUNTERS.index(name))


def statistic_register(port, name):
    return port_register(port, STATISTIC_BASE + 4 * STATISTICS.index(name))


def tlp_class(fmt_type):
    """Flow-control class from the first header byte: messages and memory writes are posted,
    completions are completions, every other request is non-posted."""
    kind = fmt_type & 0x1F
    with_data = bool(fmt_type & 0x40)
    if kind >> 3 == 0b10:
        return "posted"
    if kind >> 1 == 0b0101:
        return "completion"
    if kind == 0 and with_data:
        return "posted"
    return "nonposted"


def payload_bytes(fmt_type, length_dw):
    """Four bytes per DW of Length, whatever the byte enables; nothing without data."""
    if not fmt_type & 0x40:
        return 0
    return 4 * (length_dw if length_dw else 1024)


def _strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


class RegisterModel:
    def __init__(self, build, block, ports, port_models):
        self.build = build
        self.block = block
        self.ports = ports
        self.port_models = port_models
        self.counters = [defaultdict(int) for _ in range(build.ports)]
        self.statistics = [defaultdict(int) for _ in range(build.ports)]
        self.statistics_uncertain = [set() for _ in range(build.ports)]
        self.order_weight = [ORDER_WEIGHT_RESET] * build.ports
        self.dma_weight = [DMA_WEIGHT_RESET] * build.ports
        self.peer_enable = [0] * build.ports
        self.peer_weight = [self.peer_weight_reset()] * build.ports
        self.host_windows = {}
        self.dma_ctrl = DMA_CTRL_RESET
        self.peer_connected = PEER_CONNECTED
        self.uncertain = [set() for _ in range(build.ports)]
        self.decode_errors = 0
        self.link_up = [False] * build.ports
        self.errors = port_models[0].errors if port_models else []
        self.containment = None
        self.cycle = 0
        self.reset()

    # Reset values of every field
    def reset(self):
        for counter in self.counters:
            counter.clear()
        for uncertain in self.uncertain:
            uncertain.clear()
        for statistics in self.statistics:
            statistics.clear()
        for uncertain in self.statistics_uncertain:
            uncertain.clear()
        self.order_weight = [ORDER_WEIGHT_RESET] * self.build.ports
        self.dma_weight = [DMA_WEIGHT_RESET] * self.build.ports
        self.peer_enable = [0] * self.build.ports
        self.peer_weight = [self.peer_weight_reset()] * self.build.ports
        self.dma_ctrl = DMA_CTRL_RESET
        self.host_windows = {base + 4 * field: value for base, words in HOST_WINDOWS.items()
                             for field, value in enumerate(words)}
        self.decode_errors = 0
        self.block.ecam_enable = False
        self.block.ecam_base = 0
        for index, settings in enumerate(self.ports):
            settings.windows = [Window(False, 0, 0xFFF), Window(False, 0, 0xFFF)]
            settings.requester_id = index << 3
            settings.secondary_bus = 0
            settings.subordinate_bus = 0
            settings.max_read_request = 2
            settings.max_payload = 0
            settings.rcb_128 = False
            settings.tag_limit = 0
            settings.ten_bit_tags = False
            settings.timeout_ticks = 5000
            settings.tick_prescaler = 5330
            settings.error_all_ones = False
            settings.crs_visible = False
            settings.crs_retry_delay = 100
            settings.crs_retry_limit = 8
        self.ctrl_raw = [self._ctrl_value(settings) for settings in self.ports]
        self.window_raw = [[[0, 0, 0, 0], [0, 0, 0, 0]] for _ in self.ports]

    def peer_weight_reset(self):
        return sum(1 << (4 * source) for source in range(self.build.ports))

    def peer_enable_mask(self, source):
        return ((1 << self.build.ports) - 1) & ~(1 << source)

    def peer_weight_mask(self):
        return (1 << (4 * self.build.ports)) - 1

    def count_decode_error(self):
        self.decode_errors = min(self.decode_errors + 1, MASK32)

    # Traffic counters
    def count_tlp(self, port, direction, fmt_type, length_dw):
        group = tlp_class(fmt_type)
        self.statistics[port][f"{direction}_{group}_tlps"] += 1
        self.statistics[port][f"{direction}_{group}_bytes"] += payload_bytes(fmt_type, length_dw)

    def count_write(self, port, name):
        self.statistics[port][name] += 1

    def traffic_unknown(self, port, names):
        """The counters named can no longer be predicted until they are cleared."""
        self.statistics_uncertain[port].update(names)

    def traffic_unknown_direction(self, port, direction):
        self.traffic_unknown(port, [name for name in STATISTICS if name.startswith(direction)])

    # Address decode of the register block
    def locate(self, address):
        """(port or None, offset) for a mapped register, else None."""
        if address & 3:
            return None
        if self._error_block(address) is not None:
            return self._error_block(address)
        if address < PORT_BASE:
            if address in (GLOBAL_ID, GLOBAL_BUILD0, GLOBAL_BUILD1, GLOBAL_BUILD2,
                           GLOBAL_ECAM_CTRL, GLOBAL_ECAM_BASE_LO, GLOBAL_ECAM_BASE_HI,
                           GLOBAL_DECODE_ERRORS, GLOBAL_DMA_CTRL) \
                    or address in self.host_windows:
                return None, address
            return None
        if PEER_BASE <= address < PEER_BASE + PORT_BASE:
            offset = address - PEER_BASE
            index = (offset & 0x1F) // 4
            if self.peer_connected and offset < 2 * PEER_WEIGHT and index < self.build.ports:
                return "peer", offset
            return None
        if address >= PEER_BASE:
            return None
        port = (address - PORT_BASE) // PORT_STRIDE
        offset = (address - PORT_BASE) % PORT_STRIDE
        if port >= self.build.ports:
            return None
        mapped = offset < 0x20 or offset in (CTRL, REQUESTER_ID, BUS, TAG_LIMIT, TIMEOUT,
                                             PRESCALER, CRS_RETRY, STATUS, CELLS, TAGS_OUT,
                                             ORDER_WEIGHT, DMA_WEIGHT)
        mapped = mapped or COUNTER_BASE <= offset < COUNTER_BASE + 4 * len(COUNTERS)
        mapped = mapped or STATISTIC_BASE <= offset < STATISTIC_BASE + 4 * len(STATISTICS)
        return (port, offset) if mapped else None

    # Predicted read value, or None where the value depends on timing (gauges under traffic)
    def read_value(self, address, idle=False):
        if self._error_block(address) is not None:
            return self._error_read(*self._error_block(address))
        where = self.locate(address)
        if where is None:
            return 0
        port, offset = where
        build = self.build
        if port == "peer":
            index = (offset & 0x1F) // 4
            return self.peer_enable[index] if offset < PEER_WEIGHT else self.peer_weight[index]
        if port is None:
            if offset == GLOBAL_DMA_CTRL:
                return self.dma_ctrl
            if offset in self.host_windows:
                return self.host_windows[offset]
            return {
                GLOBAL_ID: ID_VALUE,
                GLOBAL_BUILD0: build.ports | (build.data_bits << 16),
                GLOBAL_BUILD1: build.tags | (build.buffer_kib << 16),
                GLOBAL_BUILD2: build.axi_id_bits | (DMA_SLOTS << 8),
                GLOBAL_ECAM_CTRL: int(self.block.ecam_enable),
                GLOBAL_ECAM_BASE_LO: self.block.ecam_base & 0xF000_0000,
                GLOBAL_ECAM_BASE_HI: (self.block.ecam_base >> 32) & MASK32,
                GLOBAL_DECODE_ERRORS: self.decode_errors,
            }[offset]
        settings = self.ports[port]
        if offset < 0x20:
            window = settings.windows[offset // WIN_STRIDE]
            field = offset % WIN_STRIDE
            return {
                WIN_BASE_LO: window.base & 0xFFFF_F000,
                WIN_BASE_HI: (window.base >> 32) & MASK32,
                WIN_LIMIT_LO: (window.limit & 0xFFFF_F000) | 0xFFF,
                WIN_LIMIT_HI: (window.limit >> 32) & MASK32,
            }[field]
        if offset == CTRL:
            return self._ctrl_value(settings)
        if offset == REQUESTER_ID:
            return settings.requester_id
        if offset == BUS:
            return settings.secondary_bus | (settings.subordinate_bus << 8)
        if offset == TAG_LIMIT:
            return settings.tag_limit
        if offset == TIMEOUT:
            return settings.timeout_ticks
        if offset == PRESCALER:
            return settings.tick_prescaler
        if offset == CRS_RETRY:
            return settings.crs_retry_delay | (settings.crs_retry_limit << 16)
        if offset == STATUS:
            if self.containment is not None:
                return self._status_values(port)
            return int(self.link_up[port])
        if offset == CELLS:
            return (build.cells | (0 << 16)) if idle else None
        if offset == TAGS_OUT:
            # Quarantined tags count, and a flushed tag may still be held
            held = self.port_models and self.port_models[port].tracker.held_until() > self.cycle
            return 0 if idle and not held else None
        if offset == ORDER_WEIGHT:
            return self.order_weight[port]
        if offset == DMA_WEIGHT:
            return self.dma_weight[port]
        if offset >= STATISTIC_BASE:
            name = STATISTICS[(offset - STATISTIC_BASE) // 4]
            if name in self.statistics_uncertain[port]:
                return None
            return min(self.statistics[port][name], MASK32)
        name = COUNTERS[(offset - COUNTER_BASE) // 4]
        if name in self.uncertain[port]:
            return None
        return min(self.counters[port][name], MASK32)

    def _ctrl_value(self, settings):
        value = 0
        value |= CTRL_WIN0_EN if settings.windows[0].enable else 0
        value |= CTRL_WIN1_EN if settings.windows[1].enable else 0
        value |= CTRL_RCB_128 if settings.rcb_128 else 0
        value |= CTRL_TEN_BIT_TAGS if settings.ten_bit_tags else 0
        value |= CTRL_ERROR_ALL_ONES if settings.error_all_ones else 0
        value |= CTRL_CRS_VISIBLE if settings.crs_visible else 0
        value |= settings.max_read_request << CTRL_MRRS_SHIFT
        value |= settings.max_payload << CTRL_MPS_SHIFT
        return value

    # Effect of a write on the settings
    def write(self, address, value, error, strobe=0xF):
        where = self.locate(address)
        expect_error = where is None
        if bool(error) != expect_error:
            self.errors.append(f"APB write {address:#06x}: PSLVERR {int(error)}, expected "
                               f"{int(expect_error)}")
        if where is None:
            return
        if self._error_block(address) is not None:
            self._error_write(*self._error_block(address), value, strobe)
            return
        port, offset = where
        mask = _strobe_mask(strobe)

        def merge(old):
            return (old & ~mask) | (value & mask)

        if port == "peer":
            index = (offset & 0x1F) // 4
            if offset < PEER_WEIGHT:
                self.peer_enable[index] = merge(self.peer_enable[index]) \
                    & self.peer_enable_mask(index)
            else:
                self.peer_weight[index] = merge(self.peer_weight[index]) \
                    & self.peer_weight_mask()
            return
        if port is None:
            if offset == GLOBAL_DMA_CTRL:
                self.dma_ctrl = merge(self.dma_ctrl) & DMA_CTRL_MASK
            elif offset in self.host_windows:
                field = (offset - GLOBAL_DMA_BASE_LO) % 16
                # Bases keep address bits 31:12 and limits read bits 11:0 as ones
                value = merge(self.host_windows[offset])
                if field == 0:
                    value &= 0xFFFF_F000
                elif field == 8:
                    value |= 0xFFF
                self.host_windows[offset] = value
            elif offset == GLOBAL_ECAM_CTRL:
                self.block.ecam_enable = bool(merge(int(self.block.ecam_enable)) & 1)
            elif offset == GLOBAL_ECAM_BASE_LO:
                low = merge(self.block.ecam_base & MASK32) & 0xF000_0000
                self.block.ecam_base = (self.block.ecam_base & ~MASK32) | low
            elif offset == GLOBAL_ECAM_BASE_HI:
                high = merge((self.block.ecam_base >> 32) & MASK32)
                self.block.ecam_base = (high << 32) | (self.block.ecam_base & MASK32)
            elif offset == GLOBAL_DECODE_ERRORS:
                self.decode_errors = 0
            return
        settings = self.ports[port]
        if offset < 0x20:
            window = settings.windows[offset // WIN_STRIDE]
            field = offset % WIN_STRIDE
            if field == WIN_BASE_LO:
                low = merge(window.base & MASK32) & 0xFFFF_F000
                window.base = (window.base & ~MASK32) | low
            elif field == WIN_BASE_HI:
                window.base = (merge((window.base >> 32) & MASK32) << 32) | (window.base & MASK32)
            elif field == WIN_LIMIT_LO:
                low = (merge(window.limit & MASK32) & 0xFFFF_F000) | 0xFFF
                window.limit = (window.limit & ~MASK32) | low
            elif field == WIN_LIMIT_HI:
                window.limit = ((merge((window.limit >> 32) & MASK32) << 32)
                                | (window.limit & MASK32))
        elif offset == CTRL:
            raw = merge(self._ctrl_value(settings)) & CTRL_RW_MASK
            settings.windows[0].enable = bool(raw & CTRL_WIN0_EN)
            settings.windows[1].enable = bool(raw & CTRL_WIN1_EN)
            settings.rcb_128 = bool(raw & CTRL_RCB_128)
            settings.ten_bit_tags = bool(raw & CTRL_TEN_BIT_TAGS)
            settings.error_all_ones = bool(raw & CTRL_ERROR_ALL_ONES)
            settings.crs_visible = bool(raw & CTRL_CRS_VISIBLE)
            settings.max_read_request = min((raw >> CTRL_MRRS_SHIFT) & 7, 5)
            settings.max_payload = min((raw >> CTRL_MPS_SHIFT) & 7, 2)
        elif offset == REQUESTER_ID:
            settings.requester_id = merge(settings.requester_id) & 0xFFFF
        elif offset == BUS:
            raw = merge(settings.secondary_bus | (settings.subordinate_bus << 8))
            settings.secondary_bus = raw & 0xFF
            settings.subordinate_bus = (raw >> 8) & 0xFF
        elif offset == TAG_LIMIT:
            settings.tag_limit = merge(settings.tag_limit) & 0x7FF
        elif offset == TIMEOUT:
            settings.timeout_ticks = merge(settings.timeout_ticks) & 0xFFFF
        elif offset == PRESCALER:
            settings.tick_prescaler = merge(settings.tick_prescaler) & 0xFF_FFFF
        elif offset == CRS_RETRY:
            raw = merge(settings.crs_retry_delay | (settings.crs_retry_limit << 16))
            settings.crs_retry_delay = raw & 0xFFFF
            settings.crs_retry_limit = (raw >> 16) & 0xFF
        elif offset == ORDER_WEIGHT:
            self.order_weight[port] = merge(self.order_weight[port]) & ORDER_WEIGHT_MASK
        elif offset == DMA_WEIGHT:
            self.dma_weight[port] = merge(self.dma_weight[port]) & DMA_WEIGHT_MASK
        elif offset >= STATISTIC_BASE:
            name = STATISTICS[(offset - STATISTIC_BASE) // 4]
            self.statistics[port][name] = 0
            self.statistics_uncertain[port].discard(name)
        elif offset >= COUNTER_BASE:
            name = COUNTERS[(offset - COUNTER_BASE) // 4]
            self.counters[port][name] = 0
            self.uncertain[port].discard(name)

    def check_read(self, address, value, error, idle=False):
        expect_error = self.locate(address) is None
        if bool(error) != expect_error:
            self.errors.append(f"APB read {address:#06x}: PSLVERR {int(error)}, expected "
                               f"{int(expect_error)}")
        expected = self.read_value(address, idle)
        if isinstance(expected, set):
            if value not in expected:
                self.errors.append(f"APB read {address:#06x}: {value:#010x}, expected one of "
                                   + ", ".join(f"{item:#010x}" for item in sorted(expected)))
            return
        if expected is not None and value != expected:
            self.errors.append(f"APB read {address:#06x}: {value:#010x}, expected "
                               f"{expected:#010x}")

    # Register writes that set a port or the block up
    def block_setup(self, ecam_base):
        return [(GLOBAL_ECAM_BASE_LO, ecam_base & MASK32),
                (GLOBAL_ECAM_BASE_HI, (ecam_base >> 32) & MASK32),
                (GLOBAL_ECAM_CTRL, 1)]

    def window_setup(self, port, index, window):
        base = port_register(port, index * WIN_STRIDE)
        settings = self.ports[port]
        ctrl = self._ctrl_value(settings)
        bit = CTRL_WIN0_EN if index == 0 else CTRL_WIN1_EN
        ctrl = (ctrl | bit) if window.enable else (ctrl & ~bit)
        return [(base + WIN_BASE_LO, window.base & MASK32),
                (base + WIN_BASE_HI, window.base >> 32),
                (base + WIN_LIMIT_LO, window.limit & MASK32),
                (base + WIN_LIMIT_HI, window.limit >> 32),
                (port_register(port, CTRL), ctrl)]

    def port_setup(self, port, settings):
        writes = []
        for index, window in enumerate(settings["windows"]):
            writes += self.window_setup(port, index, window)[:4]
        ctrl = 0
        ctrl |= CTRL_WIN0_EN if settings["windows"][0].enable else 0
        ctrl |= CTRL_WIN1_EN if settings["windows"][1].enable else 0
        ctrl |= CTRL_RCB_128 if settings["rcb_128"] else 0
        ctrl |= CTRL_TEN_BIT_TAGS if settings["ten_bit_tags"] else 0
        ctrl |= CTRL_ERROR_ALL_ONES if settings["error_all_ones"] else 0
        ctrl |= CTRL_CRS_VISIBLE if settings["crs_visible"] else 0
        ctrl |= settings["max_read_request"] << CTRL_MRRS_SHIFT
        writes.append((port_register(port, CTRL), ctrl))
        writes.append((port_register(port, REQUESTER_ID), settings["requester_id"]))
        writes.append((port_register(port, BUS), settings["secondary_bus"]
                       | (settings["subordinate_bus"] << 8)))
        writes.append((port_register(port, TAG_LIMIT), settings["tag_limit"]))
        if "timeout_ticks" in settings:
            writes.append((port_register(port, TIMEOUT), settings["timeout_ticks"]))
        if "tick_prescaler" in settings:
            writes.append((port_register(port, PRESCALER), settings["tick_prescaler"]))
        return writes

    def id_register(self):
        return GLOBAL_ID

    async def read_gauges(self, tb, port):
        cells, _ = await tb.apb.read(port_register(port, CELLS))
        tags, _ = await tb.apb.read(port_register(port, TAGS_OUT))
        return (cells & 0x1FFF, (cells >> 16) & 0x1FFF, tags & 0x7FF)

    def gauge_addresses(self):
        return {port_register(port, offset) for port in range(self.build.ports)
                for offset in (CELLS, TAGS_OUT)}

    def all_addresses(self):
        addresses = [GLOBAL_ID, GLOBAL_BUILD0, GLOBAL_BUILD1, GLOBAL_BUILD2, GLOBAL_ECAM_CTRL,
                     GLOBAL_ECAM_BASE_LO, GLOBAL_ECAM_BASE_HI, GLOBAL_DECODE_ERRORS,
                     GLOBAL_DMA_CTRL] + sorted(self.host_windows)
        for port in range(self.build.ports):
            for offset in list(range(0, 0x20, 4)) + [CTRL, REQUESTER_ID, BUS, TAG_LIMIT,
                                                       TIMEOUT, PRESCALER, CRS_RETRY, STATUS,
                                                       CELLS, TAGS_OUT, ORDER_WEIGHT,
                                                       DMA_WEIGHT]:
                addresses.append(port_register(port, offset))
            for name in COUNTERS:
                addresses.append(counter_register(port, name))
        return addresses

    def peer_addresses(self):
        return [peer_enable_register(port) for port in range(self.build.ports)] + \
            [peer_weight_register(port) for port in range(self.build.ports)]

    def statistic_addresses(self):
        return [statistic_register(port, name) for port in range(self.build.ports)
                for name in STATISTICS]

    # Port error and containment blocks
    def _error_block(self, address):
        if self.containment is None or address & 3 or address < ERROR_BLOCK_BASE:
            return None
        port = (address - ERROR_BLOCK_BASE) // ERROR_BLOCK_STRIDE
        offset = (address - ERROR_BLOCK_BASE) % ERROR_BLOCK_STRIDE
        if port >= self.build.ports or not self.containment.blocks[port].mapped(offset):
            return None
        return port, offset

    def _uncertain_kinds(self, port):
        kinds = {COUNTER_KIND[name] for name in self.uncertain[port] if name in COUNTER_KIND}
        if "malformed" in self.uncertain[port]:
            kinds |= {"MALFORMED_TLP", "CRS_CPL"}
        return {KIND[name].code for name in kinds}

    def _error_read(self, port, offset):
        containment = self.containment
        block = containment.blocks[port]
        cycle = containment.now()
        unsure = self._uncertain_kinds(port)
        if offset == CONTAIN_STATUS:
            return containment.state(port, cycle)
        if offset == ERR_STATUS:
            value = block.read_value(offset)
            loose = sum(1 << code for code in unsure)
            if not loose:
                return value
            choices = set()
            subset = loose
            while True:
                choices.add((value & ~loose) | subset)
                if subset == 0:
                    return choices
                subset = (subset - 1) & loose
        if offset >= ERR_COUNT_BASE and (offset - ERR_COUNT_BASE) // 4 in unsure:
            return None
        value = block.read_value(offset)
        if offset == CONTAIN_CTRL and containment.current(port) is not None \
                and block.release_pending and (containment.release_allowed(port, cycle)
                                               or containment.current(port).release_uncertain):
            return {value, value & ~2}
        return value

    def _error_write(self, port, offset, value, strobe):
        containment = self.containment
        action = containment.blocks[port].write(offset, value, strobe)
        cycle = containment.now()
        if action == "trigger":
            containment.trigger(port, cycle, "software")
        if action == "release" or (offset == CONTAIN_CTRL and value & 2 and strobe & 1):
            containment.request_release(port, cycle)

    def _status_values(self, port):
        link = int(self.link_up[port])
        states = self.containment.state(port, self.containment.now())
        values = {link | (0 if state == STATE_RUNNING else 2) for state in states}
        episode = self.containment.current(port)
        if episode is None and self.containment.episodes[port]:
            last = self.containment.episodes[port][-1]
            if self.containment.now() <= last.release + 2:
                values |= {link | 2}
        return values if len(values) > 1 else values.pop()

    def error_addresses(self):
        addresses = []
        for port in range(self.build.ports):
            for offset in self.containment.blocks[port].all_offsets():
                addresses.append(error_register(port, offset))
        return addresses
