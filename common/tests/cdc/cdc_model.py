"""Reference models of the common crossing pieces, from their specification: the two-flop
synchronizer (cmn_sync) and the four-phase handshake crossing (cmn_hs_cross). Each side is
stepped at a rising edge of its clock from the values every signal had just before it; a
payload may carry a Python token beside its bits (the bench's record of what travels)."""


class Sync:
    """cmn_sync: two flops on the destination clock, both reset to `reset_value`;
    q in cycle c is d just before the edge that began cycle c-1."""

    def __init__(self, reset_value: int = 0):
        self.reset_value = reset_value
        self.first = reset_value
        self.q = reset_value

    def reset(self):
        self.first = self.reset_value
        self.q = self.reset_value

    def edge(self, d: int):
        self.q = self.first
        self.first = int(d)


class HsCross:
    """cmn_hs_cross: source flops req, payload (data, token), ack synchronizer (reset 1);
    destination request synchronizer (reset 1) and ack flop (reset 1)."""

    def __init__(self):
        self.req = 0
        self.data = 0
        self.token = None
        self.ack_s = Sync(1)
        self.req_s = Sync(1)
        self.ack = 1
        self.launches = 0
        self.deliveries = 0

    # -- source side ---------------------------------------------------------------------------
    def src_reset(self):
        self.req = 0
        self.ack_s.reset()

    def src_ready(self, clr: int = 0) -> int:
        """Request low, synchronized acknowledge low, no clear in this cycle."""
        return int(not self.req and not self.ack_s.q and not clr)

    def src_edge(self, valid: int, data: int = 0, token=None, clr: int = 0,
                 ack_in: int = None) -> bool:
        """Rising source edge ending a cycle with `valid`/`data`/`clr`; True at a launch.
        `ack_in`: the destination's ack from before this time, when a destination edge
        coincides with this one and has already been stepped."""
        ready = self.src_ready(clr)
        ack_seen = self.ack_s.q
        launched = False
        if clr:
            self.req = 0
        elif valid and ready:
            self.req = 1
            self.data = data
            self.token = token
            launched = True
            self.launches += 1
        elif self.req and ack_seen:
            self.req = 0
        self.ack_s.edge(self.ack if ack_in is None else ack_in)
        return launched

    # -- destination side ----------------------------------------------------------------------
    def dst_reset(self):
        self.req_s.reset()
        self.ack = 1

    def dst_valid(self, clr: int = 0) -> int:
        return int(self.req_s.q and not self.ack and not clr)

    def dst_data(self, clr: int = 0) -> int:
        return self.data if self.dst_valid(clr) else 0

    def dst_edge(self, clr: int = 0, req_in: int = None) -> bool:
        """Rising destination edge ending a cycle with `clr`; True if that cycle was valid.
        `req_in`: the source's request from before this time (a coinciding source edge)."""
        valid = self.dst_valid(clr)
        if valid:
            self.deliveries += 1
        self.ack = 1 if clr else self.req_s.q
        self.req_s.edge(self.req if req_in is None else req_in)
        return bool(valid)
