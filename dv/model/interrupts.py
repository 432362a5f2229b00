"""INTx records on the interrupt stream, by the pin levels and the one record on offer."""

PINS = 4


class IntxRecords:
    """Each port sets a level per pin, and a pin's level is the OR across ports. A record is
    offered when the stream has none on offer, for a pin whose level differs from the one it
    sent last, and it carries the level of that moment. An offered record stays until the
    stream takes it, so changes made meanwhile merge into the pin's next record. The order of
    records of different pins is free, so the records are kept per pin."""

    def __init__(self, ports):
        self.levels = [[0] * PINS for _ in range(ports)]
        self.sent = [0] * PINS
        self.ready = True
        self.offered = False
        self.records = []

    def pin_level(self, pin):
        return int(any(levels[pin] for levels in self.levels))

    def message(self, port, pin, level):
        self.levels[port][pin] = int(bool(level))
        self._offer()

    def drop(self, port):
        """Link down or containment of a port clears its levels."""
        self.levels[port] = [0] * PINS
        self._offer()

    def occupy(self):
        """A record of another kind is offered while the stream has none on offer."""
        if not self.offered:
            self.offered = True
        self._offer()

    def set_ready(self, ready):
        self.ready = bool(ready)
        self._offer()

    def _offer(self):
        while True:
            if self.offered:
                if not self.ready:
                    return
                self.offered = False
            waiting = [pin for pin in range(PINS) if self.pin_level(pin) != self.sent[pin]]
            if not waiting:
                return
            pin = waiting[0]
            self.sent[pin] = self.pin_level(pin)
            self.records.append((pin, self.sent[pin]))
            self.offered = True

    def of_pin(self, pin):
        return [level for each, level in self.records if each == pin]
