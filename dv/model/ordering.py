"""Outbound ordering table, checked on every TLP a port transmits."""

ATTR_RO = 0x2
ATTR_IDO = 0x4


class OrderingChecker:
    """A non-posted request or a completion must not pass a posted write that was earlier.

    A posted write is earlier for certain when its B was seen before the other request entered
    the block (its AR, its configuration W beat, or the device request a completion answers).
    A completion with RO set passes freely, and one with IDO set passes posted writes of other
    requester IDs, as does a request with IDO set."""

    def __init__(self, model):
        self.model = model
        self.device_requests = [dict() for _ in range(model.build.ports)]
        self.checked = 0
        self.violations = 0

    def reset(self):
        for requests in self.device_requests:
            requests.clear()

    def on_rx(self, port, tlp, cycle):
        if tlp is not None and tlp.is_nonposted():
            self.device_requests[port][(int(tlp.requester_id), tlp.tag)] = cycle

    def on_tx(self, port, tlp, cycle, entered):
        self.checked += 1
        if tlp.is_posted():
            return
        attr = int(tlp.attr)
        if tlp.is_nonposted():
            own_id = int(tlp.requester_id)
        else:
            if attr & ATTR_RO:
                return
            own_id = int(tlp.completer_id)
            entered = self.device_requests[port].pop((int(tlp.requester_id), tlp.tag), None)
        if entered is None or entered < 0:
            return
        for burst in self.model.writes.posted[port]:
            if not 0 <= burst.b_cycle < entered or burst.done_cycle >= 0:
                continue
            if attr & ATTR_IDO and burst.settings.requester_id != own_id:
                continue
            self.violations += 1
            self.model.error(
                f"port {port} cycle {cycle}: {tlp.fmt_type.name} passed the posted write of AW "
                f"{burst.aw.serial} (ID {burst.aw.id:#x} addr {burst.aw.addr:#x}), whose B at "
                f"cycle {burst.b_cycle} came before the request entered at cycle {entered}; "
                f"{len(burst.received)} of its MWr TLPs were sent")
            return
