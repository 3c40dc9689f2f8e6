"""Port domain of an asynchronous port (crossings chapter): in flops, edge detect, the merge
of pending kinds with its accounting, the source side of the in crossing, the destination side
of the out crossing, the port_trig_o flop and the port-domain reset synchronizer. Also the
events and transfers the bench follows."""

from cdc_model import HsCross, Sync

from .defs import KIND_FAULT, KIND_TRIG


class Event:
    """One generated event (a rising edge seen by a front end) and its fate."""

    __slots__ = ("ident", "port", "kind", "start", "detect", "fate", "map_cycle", "idle")

    def __init__(self, ident: int, port: int, kind: int, start: int, detect: int):
        self.ident = ident
        self.port = port
        self.kind = kind
        self.start = start  # time of the edge that began port cycle N
        self.detect = detect  # port cycle (N + 1) whose evt bit it is
        self.fate = None  # "delivered", "merged" or "discarded"
        self.map_cycle = None
        self.idle = False  # delivered with an idle crossing (launched in its own cycle)


class Transfer:
    """Payload token of an in-crossing transfer: the events it delivers and merges."""

    __slots__ = ("kinds", "count", "delivered", "merged", "idle", "taken", "at_reset")

    def __init__(self, kinds: int, count: int, delivered: list, merged: list, idle: bool):
        self.taken = False
        self.at_reset = False
        self.kinds = kinds
        self.count = count
        self.delivered = delivered
        self.merged = merged
        self.idle = idle


class Pulse:
    """An output launched by the map stage: the events of its map-stage cycle."""

    __slots__ = ("slot", "events", "map_cycle", "idle", "merged", "delivered")

    def __init__(self, slot: int, events: list, map_cycle: int, idle: bool):
        self.delivered = False
        self.slot = slot
        self.events = events
        self.map_cycle = map_cycle
        self.idle = idle
        self.merged = 0


def merge_step(pend: int, merged: int, evt: int, ready: bool):
    """The merge of one cycle: (launch, kinds, count, next pend, next merged)."""
    kinds = pend | evt
    dup = pend & evt
    count = min(255, merged + bin(dup).count("1"))
    if ready and kinds:
        return True, kinds, count, 0, 0
    return False, kinds, count, kinds, count


class PortDomain:
    """Everything of port k that runs on port_clk_i[k]."""

    def __init__(self, port: int, next_ident):
        self.port = port
        self.next_ident = next_ident  # callable: a new event identity
        self.cross_in = HsCross()
        self.cross_out = HsCross()
        self.prst = Sync(0)  # port-domain reset synchronizer, D = the release flag rel
        self.pins = [0, 0]  # trig, fault as driven now
        self.rises = [0, 0, 0]
        self.cycle = 0
        self.events = []  # every event detected here, in order
        self.discarded = 0
        self.trig_o = 0
        self.trig_token = None
        self.reset_flops()

    def reset_flops(self):
        """prst_n low: every port-k flop to its reset value (asynchronous)."""
        self.q = [0, 0]
        self.prev = [0, 0]
        self.pend = 0
        self.merged = 0
        for ev in getattr(self, "pend_events", [None, None]):
            if ev is not None and ev.fate is None:
                ev.fate = "discarded"
                self.discarded += 1
        for ev in getattr(self, "merged_events", []):
            if ev.fate is None:
                ev.fate = "discarded"
                self.discarded += 1
        self.pend_events = [None, None]
        self.merged_events = []
        self.cross_in.src_reset()
        self.cross_out.dst_reset()
        self.trig_o = 0
        self.trig_token = None

    def reset_assert(self):
        """rst_ni or port_rst_ni fell: the synchronizer and every flop reset at once."""
        self.prst.reset()
        self.reset_flops()

    def edge(self, time: int, resets_high: bool, release: int = 1):
        """Rising edge of port_clk_i[k] at `time`; `release`: the clk_i release flag rel as
        it was just before this edge (the synchronizer's D)."""
        self.rises = self.rises[1:] + [time]
        in_reset = not self.prst.q
        if resets_high:
            self.prst.edge(release)
        if in_reset:
            return
        self.cycle += 1
        evt = (self.q[0] & ~self.prev[0] & 1) | ((self.q[1] & ~self.prev[1] & 1) << 1)
        # Accounting: an event of a kind already pending is merged, else it is delivered
        # by the next launch.
        start = self.rises[0]  # cycle N began two edges before this one
        for kind in (KIND_TRIG, KIND_FAULT):
            if (evt >> kind) & 1:
                ev = Event(self.next_ident(), self.port, kind, start, self.cycle)
                self.events.append(ev)
                if (self.pend >> kind) & 1:
                    self.merged_events.append(ev)
                else:
                    self.pend_events[kind] = ev
        ready = self.cross_in.src_ready()
        launch, kinds, count, self.pend, self.merged = merge_step(self.pend, self.merged, evt,
                                                                  ready)
        token = None
        if launch:
            delivered = [ev for ev in self.pend_events if ev is not None]
            idle = all(ev.detect == self.cycle for ev in delivered)
            token = Transfer(kinds, count, delivered, self.merged_events, idle)
            self.pend_events = [None, None]
            self.merged_events = []
        self.cross_in.src_edge(int(kinds != 0), kinds | (count << 2), token)
        out_valid = self.cross_out.dst_valid(0)
        out_token = self.cross_out.token if out_valid else None
        self.cross_out.dst_edge(0)
        self.trig_o = out_valid
        self.trig_token = out_token
        if out_token is not None:
            out_token.delivered = True
        self.prev = list(self.q)
        self.q = list(self.pins)


class PortUp:
    """clk_i side of an async port's reset: two synchronizers give port_up; the release flag
    rel, the D of the port-domain reset synchronizer."""

    def __init__(self):
        self.first = Sync(0)  # reset by port_rst_ni[k], D = 1
        self.up = Sync(0)  # reset by rst_ni, D = first
        self.rel = 0  # reset by rst_ni AND first; set at a clk_i edge that finds port_up low

    def reset_first(self):
        """port_rst_ni[k] fell: the first synchronizer and, through its reset, rel at once."""
        self.first.reset()
        self.rel = 0

    def reset_up(self):
        """rst_ni fell: the second synchronizer and rel at once."""
        self.up.reset()
        self.rel = 0

    def edge(self, port_rst_high: bool, rst_high: bool):
        first_q = self.first.q
        up_q = self.up.q
        if rst_high:
            self.up.edge(first_q)
        # rel's reset (rst_ni AND first) is still asserted at the edge where first rises.
        if not (rst_high and first_q):
            self.rel = 0
        elif not up_q:
            self.rel = 1
        if port_rst_high:
            self.first.edge(1)
