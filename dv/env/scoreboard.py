"""Scoreboard: feeds every observed transfer to the reference model and collects mismatches."""

from .tlp_codec import Malformed


class Scoreboard:
    def __init__(self, model, log):
        self.model = model
        self.log = log
        self.latencies = []
        self.last_r_cycle = -1
        self.completions = 0
        self.requests = 0
        self.enabled = True

    # Host side
    def on_ar(self, ar):
        if self.enabled:
            self.model.on_ar(ar)

    def on_r(self, rid, data, resp, last, cycle):
        if not self.enabled:
            return
        busy_before = self.last_r_cycle
        self.last_r_cycle = cycle
        piece = self.model.on_r(rid, data, resp, last, cycle)
        self.model.latency.on_r(piece, cycle)
        # Latency counts only for a piece whose ID had nothing ahead of it and found R free
        if piece is not None and piece.beats_sent == 1 and piece.final_rx_cycle >= 0 \
                and getattr(piece, "at_head", False) and busy_before < piece.final_rx_cycle:
            self.latencies.append((piece, cycle - piece.final_rx_cycle))

    # Link side
    def on_tx_tlp(self, port, tlp, cycle):
        if not self.enabled:
            self.model.registers.traffic_unknown_direction(port, "tx")
            return
        self._count_traffic(port, "tx", tlp)
        if self.model.containment.on_tx_contained(port, tlp, cycle):
            return
        if self.model.peer.claim_tx(port, tlp, cycle):
            return
        entered = self.model.writes.claim_tx(port, tlp, cycle)
        if entered is not None:
            self.model.ordering.on_tx(port, tlp, cycle, entered)
            return
        if tlp.is_nonposted():
            self.requests += 1
            piece = self.model.on_request(port, tlp, cycle)
            self.model.ordering.on_tx(port, tlp, cycle, piece.entered if piece else None)
        elif self.model.containment.on_tx_other(port, tlp, cycle):
            return
        else:
            self.model.ordering.on_tx(port, tlp, cycle, None)
            self.model.error(f"port {port} cycle {cycle}: unexpected TLP from the block {tlp!r}")

    # Host write side
    def on_aw(self, aw):
        if self.enabled:
            self.model.writes.on_aw(aw)

    def on_w(self, data, strobe, last, cycle):
        if self.enabled:
            self.model.writes.on_w(data, strobe, last, cycle)

    def on_b(self, bid, resp, cycle):
        if self.enabled:
            self.model.writes.on_b(bid, resp, cycle)

    # Traffic counters; a TLP cut by containment may or may not have counted
    def _count_traffic(self, port, direction, tlp):
        registers = self.model.registers
        if self.model.containment.episodes[port]:
            registers.traffic_unknown_direction(port, direction)
        elif tlp is None or isinstance(tlp, Malformed) or getattr(tlp, "injected", False) \
                or not all(hasattr(tlp, name) for name in ("fmt", "type", "length")):
            registers.traffic_unknown_direction(port, direction)
        else:
            registers.count_tlp(port, direction, (int(tlp.fmt) << 5) | int(tlp.type),
                                int(tlp.length))

    def on_rx_done(self, port, tlp, cycle):
        # The block numbers posted requests whether or not the model follows them
        self.model.latency.on_rx(port, tlp)
        if self.enabled:
            self._count_traffic(port, "rx", tlp)
        else:
            self.model.registers.traffic_unknown_direction(port, "rx")
        if getattr(tlp, "injected", False):
            if self.enabled:
                if tlp.kind in ("dma", "peer") and tlp.tlp is not None:
                    self.model.peer.on_request(port, tlp.tlp, cycle, tlp.header)
                self.model.containment.on_injected(port, tlp, cycle)
            return
        if isinstance(tlp, Malformed):
            if self.enabled and self.model.containment.on_completion(port, tlp,
                                                                     cycle) != "dropped":
                self.model.registers.counters[port]["malformed"] += 1
                self.model.containment.occur(port, "MALFORMED_TLP", cycle,
                                             getattr(tlp, "header", None))
            return
        if self.enabled and tlp is not None and not tlp.is_completion():
            self.model.peer.on_request(port, tlp, cycle)
            self.model.containment.on_device_request(port, tlp, cycle)
            return
        if self.enabled and tlp is not None:
            self.model.ordering.on_rx(port, tlp, cycle)
            self.completions += 1
            self.model.on_completion(port, tlp, cycle)

    @property
    def errors(self):
        return self.model.errors
