"""Build configuration and per-port run-time settings as the reference model sees them."""

from dataclasses import dataclass, field

CELL_BYTES = 64


@dataclass
class BuildConfig:
    ports: int = 4
    data_bits: int = 512
    tags: int = 256
    buffer_kib: int = 64
    axi_id_bits: int = 8

    @property
    def beat_bytes(self):
        return self.data_bits // 8

    @property
    def cells(self):
        return self.buffer_kib * 1024 // CELL_BYTES

    @property
    def name(self):
        return f"p{self.ports}_d{self.data_bits}_t{self.tags}_b{self.buffer_kib}_i{self.axi_id_bits}"

    def parameters(self):
        return {"PORTS": self.ports, "DATA_BITS": self.data_bits, "TAGS": self.tags,
                "BUFFER_KIB": self.buffer_kib, "AXI_ID_BITS": self.axi_id_bits}


@dataclass
class Window:
    enable: bool = False
    base: int = 0
    limit: int = 0

    def holds(self, address):
        return self.enable and self.base <= address <= self.limit


@dataclass
class PortSettings:
    windows: list = field(default_factory=lambda: [Window(), Window()])
    requester_id: int = 0
    secondary_bus: int = 0
    subordinate_bus: int = 0
    max_read_request: int = 2
    max_payload: int = 0
    rcb_128: bool = False
    tag_limit: int = 0
    ten_bit_tags: bool = False
    timeout_ticks: int = 0
    tick_prescaler: int = 0
    error_all_ones: bool = False
    crs_visible: bool = False
    crs_retry_delay: int = 0
    crs_retry_limit: int = 0

    @property
    def mrrs(self):
        return 128 << self.max_read_request

    def cut_size(self, build):
        """Read pieces end at multiples of the smaller of MRRS and the piece limit, which is
        the buffer over the usable tags rounded down to a power of two, from 512 to 4096
        bytes."""
        usable = build.tags if self.ten_bit_tags else min(build.tags, 256)
        if self.tag_limit and self.tag_limit < usable:
            usable = self.tag_limit
        limit = max(512, min(4096, build.cells * CELL_BYTES >> (usable.bit_length() - 1)))
        return min(self.mrrs, limit)

    @property
    def rcb(self):
        return 128 if self.rcb_128 else 64

    def tick_period(self, build):
        return max(self.tick_prescaler, 2 * build.tags)


@dataclass
class BlockSettings:
    ecam_enable: bool = False
    ecam_base: int = 0
