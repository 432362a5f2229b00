"""CRS on configuration reads: software visibility and re-issue after a delay."""

from .reassembly import begin

STATUS_CRS = 2
FMT_CFGRD0 = 0x04
FMT_CFGRD1 = 0x05

# Set to False to model a block that fails every CRS on a configuration read
CRS_RETRY_BUILT = True


class CrsRetry:
    def __init__(self, model):
        self.model = model
        self.built = CRS_RETRY_BUILT
        self.reissued = 0

    def waiting(self, port):
        piece = self.model.port_models[port].tracker.cfg_open
        if piece is not None and piece.state == "crs_wait":
            return piece
        return None

    def on_completion(self, port, piece, tlp, cycle):
        if not self.built or piece is None or getattr(piece, "kind", "") not in ("cfg0", "cfg1"):
            return None
        if piece.state != "waiting" or int(tlp.tc) != 0 or int(tlp.status) != STATUS_CRS:
            return None
        settings = piece.settings
        covers_vendor = (piece.target.register & 0xFFC) == 0 and (piece.first_be & 0x3) == 0x3
        piece.final_rx_cycle = cycle
        piece.quarantine = False
        if settings.crs_visible and covers_vendor:
            piece.state = "complete"
            piece.outcome = "crs_visible"
            return "crs"
        requests = getattr(piece, "requests", 1)
        piece.requests = requests
        if requests <= settings.crs_retry_limit:
            piece.state = "crs_wait"
            piece.crs_cycle = cycle
            return "crs"
        # The CRS that finds the re-issues used up ends the read as a UR would
        piece.state = "failed"
        piece.outcome = "all_ones"
        piece.fail_reason = f"crs after {requests - 1} re-issues"
        return "crs"

    def claim_request(self, port, tlp, cycle):
        """A CfgRd while a read waits out its CRS delay is that read's re-issue."""
        piece = self.waiting(port)
        fmt_type = (tlp.fmt << 5) | tlp.type
        if piece is None or fmt_type not in (FMT_CFGRD0, FMT_CFGRD1):
            return None
        target = piece.target
        completer = (target.bus << 8) | (target.device << 3) | target.function
        if (fmt_type != piece.fmt_type or tlp.first_be != piece.first_be
                or int(tlp.completer_id) != completer or tlp.address != piece.address):
            self.model.error(f"port {port} cycle {cycle}: re-issued CfgRd {fmt_type:#04x} "
                             f"{int(tlp.completer_id):#06x}/{tlp.address:#x} BE "
                             f"{tlp.first_be:04b} differs from AR {piece.ar.serial}")
        self.model.writes._check_retry_delay(port, piece, cycle, "CfgRd")
        tracker = self.model.port_models[port].tracker
        if tlp.tag != piece.tag:
            self.model.error(f"port {port} cycle {cycle}: CfgRd re-issued with tag {tlp.tag}, "
                             f"its first issue had tag {piece.tag}")
            tracker.owner.pop(piece.tag, None)
            tracker.owner[tlp.tag] = piece
            piece.tag = tlp.tag
        # The deadline stays the one of the first issue
        piece.state = "waiting"
        piece.requests += 1
        begin(piece, piece.settings)
        self.reissued += 1
        return piece
