"""The port reset table of the crossings chapter as a bench check: at each port_rst_ni
assertion the state of the port's in crossing is noted from the model (events pending in the
front end; a transfer in flight and whether a clk_i edge lay between its launch and the
reset), and after the run every event of the port must have the fate its row gives: pending
events discarded, a transfer in flight delivered once with a clk_i edge between and never
without, every other event delivered or merged. A pin held high across the reset gives one
event when the domain leaves reset, and it must be delivered."""

from cdc_bench import Mismatch


class ResetTable:
    def __init__(self, timeline, port_domain, clock: str = "clk"):
        self.timeline = timeline
        self.port = port_domain
        self.clock = clock
        self.launches = port_domain.cross_in.launches
        self.launch_time = None
        self.expect = {}  # event ident -> expected fate (None: never delivered)
        self.rows = {"pending": 0, "in_flight_delivered": 0, "in_flight_discarded": 0}
        self.held = []  # (kind, events before the release, what)

    def after_port_edge(self, time: int):
        """Call after the model's port edge at `time`: notes the launch edge of a transfer."""
        if self.port.cross_in.launches != self.launches:
            self.launches = self.port.cross_in.launches
            self.launch_time = time

    def at_assert(self, time: int):
        """Call at the port reset's assertion, before the model applies it."""
        port = self.port
        for ev in [ev for ev in port.pend_events if ev is not None] + port.merged_events:
            self.expect[ev.ident] = "discarded"
            self.rows["pending"] += 1
        cross = port.cross_in
        token = cross.token
        if cross.req and token is not None and token.delivered and \
                token.delivered[0].fate is None:
            between = self.timeline.cycles_between(self.clock, self.launch_time, time) > 0
            for ev in token.delivered:
                self.expect[ev.ident] = "delivered" if between else None
            for ev in token.merged:
                self.expect[ev.ident] = "merged" if between else None
            self.rows["in_flight_delivered" if between else "in_flight_discarded"] += 1

    def hold_across(self, kind: int, what: str):
        """Call at the release of a reset across which pin `kind` is held high."""
        self.held.append((kind, len(self.port.events), what))

    def check(self, what: str) -> dict:
        """Every event of the port against its row; returns the count of each fate."""
        fates = {}
        for ev in self.port.events:
            fates[ev.fate or "discarded"] = fates.get(ev.fate or "discarded", 0) + 1
            if ev.ident in self.expect:
                want = self.expect[ev.ident]
                if ev.fate != want:
                    raise Mismatch(f"{what}: event {ev.ident} (kind {ev.kind}, port cycle "
                                   f"{ev.detect}) {ev.fate}, the reset table gives {want}")
            elif ev.fate not in ("delivered", "merged"):
                raise Mismatch(f"{what}: event {ev.ident} (kind {ev.kind}, port cycle "
                               f"{ev.detect}) neither delivered nor merged, in no row of the "
                               "reset table")
        for kind, before, case in self.held:
            after = [ev for ev in self.port.events[before:] if ev.kind == kind]
            if not after:
                raise Mismatch(f"{what}, {case}: no event from the pin held high across the "
                               "reset")
            if after[0].fate != "delivered":
                raise Mismatch(f"{what}, {case}: the event of the pin held high across the "
                               f"reset is {after[0].fate}, not delivered")
        return fates
