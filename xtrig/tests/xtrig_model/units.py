"""Model of the port front-end unit bench: the reset bridge, the input side and the output side
of one async port (port 0) and of one same-clock port (port 1), built from the matrix model's
own pieces, stepped edge by edge like the whole matrix."""

from types import SimpleNamespace

from . import defs as D
from .matrix import Matrix
from .port import Event


class PortUnitModel:
    def __init__(self):
        self.m = Matrix(D.Params(PORTS=2, CHANNELS=1, EXT_IN=0, EXT_OUT=0, PORT_ASYNC=1,
                                 LOG_DEPTH=2))
        self.cfg = SimpleNamespace(out_delay={0: 0, 1: 0}, out_oneshot={0: 0, 1: 0})
        self.req = [0, 0]
        self.rearm = 0
        self.sc_events = []

    @property
    def port(self):
        return self.m.ports[0]

    def prst_n(self) -> int:
        return self.port.prst.q

    def port_up(self) -> int:
        return self.m.port_up[0].up.q if self.m.rst else 0

    def clk_edge(self, time: int) -> dict:
        """Edge ending a clk_i cycle: that cycle's combinational outputs."""
        m = self.m
        m.clk_rises = m.clk_rises[1:] + [time]
        if not m.rst:
            if m.port_rst[0]:
                m.port_up[0].first.edge(1)
            return None
        n = m.cycle
        up = m.port_up[0].up.q
        clr = 1 - up
        cross = self.port.cross_in
        out = {"evt_a": 0, "merged_a": 0}
        if cross.dst_valid(clr):
            out["evt_a"] = cross.data & 3
            out["merged_a"] = (cross.data >> 2) & 0xFF
            token = cross.token
            if token is not None:
                for ev in token.delivered:
                    ev.fate = "delivered"
                for ev in token.merged:
                    ev.fate = "merged"
        q, prev = m.sc_q[1], m.sc_prev[1]
        out["evt_s"] = (q[0] & ~prev[0] & 1) | ((q[1] & ~prev[1] & 1) << 1)
        out["merged_s"] = 0
        for kind in (0, 1):
            if (out["evt_s"] >> kind) & 1:
                ev = Event(m._new_ident(), 1, kind, m.clk_rises[0], n)
                ev.fate = "delivered"
                self.sc_events.append(ev)
        for slot in (0, 1):
            fired, merges = m._output(m.outs[slot], self.req[slot], n, [], bool(self.rearm),
                                      self.cfg)
            out[f"fired{slot}"] = fired
            out[f"merged{slot}"] = merges
        out["spent"] = (m.outs[0].spent, m.outs[1].spent)
        m.sc_prev[1] = m.sc_q[1]
        m.sc_q[1] = list(m.sc_pins[1])
        cross.dst_edge(clr)
        m.port_up[0].edge(bool(m.port_rst[0]), True)
        m.cycle += 1
        return out
