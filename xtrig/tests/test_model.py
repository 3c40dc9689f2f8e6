"""The reference model against statements of the specification worked by hand (no simulator):
synchronizer and handshake timing, the merge, the accounting rule and the port reset table,
the output rules, the external input filter, the log, COMMIT validation, and the targets'
latencies."""

from cdc_clocks import FixedClock, Timeline
from cdc_model import HsCross, Sync
from xtrig_model import defs as D
from xtrig_model.matrix import Access, Matrix
from xtrig_model.port import merge_step

P = D.Params()  # ports 0, 1 same-clock, 2, 3 async


class Runner:
    """Steps the matrix model along a timeline of clk_i and the async ports' clocks."""

    def __init__(self, p=P, periods=None, clk=2000):
        self.p = p
        clocks = [FixedClock("clk", clk, 100)]
        periods = periods or {}
        for k in range(p.PORTS):
            if p.is_async(k):
                clocks.append(FixedClock(f"p{k}", periods.get(k, 2600), 37 + 91 * k))
        self.timeline = Timeline(clocks)
        self.m = Matrix(p)
        self.m.rst_assert()
        self.m.rst_release()
        self.m.port_rst = {k: 1 for k in self.m.ports}
        self.pulse_at = {}  # (port, clk_i cycle) pulses of port_trig_o seen
        self.now = 0
        self.run_clk(2)  # the register port grants from cycle 1

    def step(self):
        edge = self.timeline.pop()
        self.now = edge.time
        if edge.level != 1:
            return edge
        if edge.name == "clk":
            for j in range(self.p.PORTS):
                if not self.p.is_async(j) and self.m.outs[j].pin:
                    self.pulse_at.setdefault(j, []).append(edge.time)
            self.m.clk_edge(edge.time)
        else:
            k = int(edge.name[1:])
            if self.m.ports[k].trig_o:
                self.pulse_at.setdefault(k, []).append(edge.time)
            self.m.port_edge(k, edge.time)
        return edge

    def run_clk(self, cycles: int):
        target = self.m.cycle + cycles
        while self.m.cycle < target:
            self.step()

    def until(self, done, limit=100_000):
        for _ in range(limit):
            if done():
                return
            self.step()
        raise AssertionError("model runner: condition not reached")

    def access(self, write, addr, wdata=0):
        """Present an access for one cycle (the grant is high after cycle 0)."""
        self.m.req_pins = Access(write, addr, wdata)
        self.run_clk(1)
        self.m.req_pins = None
        self.run_clk(1)

    def commit(self, cfg):
        for offset, word in D.cfg_words(self.p, cfg).items():
            self.access(True, D.CFG_STAGED + offset, word)
        self.access(True, D.REG_COMMAND, D.CMD_COMMIT)


# -- crossing pieces ----------------------------------------------------------------------------
def test_sync_two_edges():
    sync = Sync(0)
    seen = []
    for d in (1, 0, 0, 1, 1, 0):
        seen.append(sync.q)
        sync.edge(d)
    assert seen == [0, 0, 1, 0, 0, 1]
    sync.reset()
    assert sync.q == 0 and Sync(1).q == 1


def test_handshake_valid_at_second_destination_edge_and_reset_values():
    cross = HsCross()
    assert cross.src_ready() == 0 and cross.dst_valid() == 0  # each side waits for the other
    for _ in range(3):
        cross.dst_edge()  # destination sees req low, drops ack
    for _ in range(3):
        cross.src_edge(0)
    assert cross.src_ready() == 1 and cross.src_ready(clr=1) == 0
    assert cross.src_edge(1, 0x5A)  # launch edge
    assert cross.src_ready() == 0
    cross.dst_edge()
    assert cross.dst_valid() == 0  # first destination edge after the launch
    cross.dst_edge()
    assert cross.dst_valid() == 1 and cross.dst_data() == 0x5A  # second edge begins valid
    assert cross.dst_valid(clr=1) == 0
    cross.dst_edge()
    assert cross.dst_valid() == 0 and cross.dst_data() == 0  # one valid cycle per request
    for _ in range(2):
        cross.src_edge(0)
    cross.src_edge(0)  # ack seen: request falls
    assert cross.req == 0
    for _ in range(3):
        cross.dst_edge()
    for _ in range(3):
        cross.src_edge(0)
    assert cross.src_ready() == 1 and cross.deliveries == 1


def test_merge_rule():
    # Nothing pending, ready: the events launch with count 0.
    assert merge_step(0, 0, 0b11, True) == (True, 0b11, 0, 0, 0)
    # Busy: a TRIG pending and another TRIG and a FAULT: one merged, FAULT now pending.
    assert merge_step(0b01, 0, 0b11, False) == (False, 0b11, 1, 0b11, 1)
    assert merge_step(0b11, 254, 0b11, False)[2] == 255  # saturates at 255
    assert merge_step(0b11, 255, 0b01, True) == (True, 0b11, 255, 0, 0)


# -- whole matrix ---------------------------------------------------------------------------------
def test_same_clock_latency_and_accounting():
    run = Runner()
    cfg = D.reset_config(P)
    cfg.in_trig[0] = 1
    cfg.out_map[1] = 1
    run.commit(cfg)
    run.m.sc_pins[0] = [1, 0]
    start = run.m.cycle  # pins cycle N = start
    run.run_clk(1)
    run.m.sc_pins[0] = [0, 0]
    run.run_clk(4)
    # port_trig_o high in cycle N + 2: seen at the edge that ends N + 2.
    assert len(run.pulse_at[1]) == 1
    assert run.m.in_trig[0] == 1 and run.m.out_fired[1] == 1
    assert run.m.all_events()[0].map_cycle == start + 1


def test_async_latency_within_specified_bound():
    for ts, td in ((8002, 502), (502, 8002), (2602, 1394)):
        run = Runner(periods={2: ts, 3: td})
        cfg = D.reset_config(P)
        cfg.in_trig[2] = 1
        cfg.out_map[3] = 1
        run.commit(cfg)
        run.run_clk(40)
        port = run.m.ports[2]
        # Drive the pin before a port-2 edge: cycle N is the cycle that edge ends.
        run.until(lambda: run.timeline.heap[0][2] == "p2" and run.timeline.heap[0][3] == 1)
        start_n = port.rises[-1]
        port.pins = [1, 0]
        run.until(lambda: 3 in run.pulse_at)
        # pulse_at holds the edge ending the first port_trig_o cycle; its start is one period
        # earlier.
        latency = run.pulse_at[3][0] - td - start_n
        assert latency <= 2 * ts + 3 * 2000 + 3 * td, (ts, td, latency)


def test_port_reset_table_transfer_in_flight():
    """Launched, then the port reset: delivered if a clk_i edge lay between, else not."""
    for gap_edges, delivered in ((0, False), (1, True)):
        run = Runner(periods={2: 3002, 3: 3002})
        run.run_clk(30)
        port = run.m.ports[2]
        port.pins = [1, 0]
        run.until(lambda: port.cross_in.req == 1)
        port.pins = [0, 0]
        launch = run.now
        for _ in range(gap_edges):
            run.until(lambda: run.timeline.heap[0][2] == "clk" and run.timeline.heap[0][3] == 1)
            run.step()
        assert (run.now > launch) == bool(gap_edges)
        run.m.port_rst_assert(2)
        run.run_clk(6)
        run.m.port_rst_release(2)
        run.run_clk(20)
        assert run.m.in_trig[2] == int(delivered)
        assert port.events[0].fate == ("delivered" if delivered else None)


def test_output_rules_delay_merge_oneshot():
    run = Runner()
    cfg = D.reset_config(P)
    cfg.in_trig[0] = 1
    cfg.out_map[1] = 1
    cfg.out_delay[1] = 3
    run.commit(cfg)

    def pulse():
        run.m.sc_pins[0] = [1, 0]
        run.run_clk(1)
        run.m.sc_pins[0] = [0, 0]
        run.run_clk(1)

    pulse()  # map stage n: timer 3
    pulse()  # n + 2: busy, merged
    run.run_clk(10)
    assert run.m.out_fired[1] == 1 and run.m.out_merged[1] == 1
    cfg.out_oneshot[1] = 1
    cfg.out_delay[1] = 0
    run.commit(cfg)
    pulse()
    pulse()
    run.run_clk(4)
    assert run.m.out_fired[1] == 2 and run.m.outs[1].spent == 1  # second one blocked
    run.access(True, D.REG_COMMAND, D.CMD_REARM)
    assert run.m.outs[1].spent == 0


def test_ext_filter():
    p = D.Params()
    run = Runner(p)
    cfg = D.reset_config(p)
    cfg.ext_filter = 2
    cfg.ext_map[0] = 1
    run.commit(cfg)
    logged = len(run.m.log)
    for width, event in ((2, False), (3, True)):
        run.m.ext_pins[0] = 1
        run.run_clk(width)
        run.m.ext_pins[0] = 0
        run.run_clk(12)
        assert (len(run.m.log) > logged) == event
        logged = len(run.m.log)
    assert run.m.log[-1].ext == 1


def test_log_freeze_and_full():
    run = Runner()
    cfg = D.reset_config(P)
    cfg.log_freeze = 2
    run.commit(cfg)
    for _ in range(5):
        run.m.sc_pins[0] = [1, 0]
        run.run_clk(1)
        run.m.sc_pins[0] = [0, 0]
        run.run_clk(2)
    assert len(run.m.log) == 3 and run.m.log_state == D.FROZEN
    assert run.m.log_lost == 1 and run.m.fault_counts[D.F_LOG_FULL] == 2


def test_validation_reasons():
    p = D.Params()
    cfg = D.reset_config(p)
    assert D.validate(p, cfg) == D.R_NONE
    bad = cfg.copy()
    bad.out_delay[D.EXT_OUT_BASE] = 256
    assert D.validate(p, bad) == D.R_DELAY_RANGE
    bad = cfg.copy()
    bad.out_delay[5] = 300  # no output 5 at PORTS 4: not checked
    assert D.validate(p, bad) == D.R_NONE
    bad = cfg.copy()
    bad.gate = 1 << 4
    assert D.validate(p, bad) == D.R_CHANNEL_RANGE
    bad.log_freeze = 32
    assert D.validate(p, bad) == D.R_CHANNEL_RANGE  # the lowest reason
    bad.gate = 0
    assert D.validate(p, bad) == D.R_LOG_FREEZE_RANGE


def test_port_reset_release_flag():
    """A port reset shorter than any period: the port domain leaves reset at the second port
    edge after the third clk_i edge after port_rst_ni rises (the release flag rises at that
    clk_i edge, with port_up still low), and a pin held high across it is delivered once."""
    for period in (500, 1000, 4000, 8000):
        run = Runner(periods={2: period, 3: period})
        port = run.m.ports[2]
        port.pins = [1, 0]
        run.run_clk(30)
        assert run.m.in_trig[2] == 1
        run.m.port_rst_assert(2)
        run.m.port_rst_release(2)
        clk_rises = []
        released = None
        while released is None:
            edge = run.step()
            if edge.level == 1 and edge.name == "clk":
                clk_rises.append(edge.time)
                up = run.m.port_up[2]
                assert up.rel == int(len(clk_rises) >= 3), (period, len(clk_rises))
                # port_up: low from the second clk_i edge after the fall, up at the fourth.
                if len(clk_rises) in (2, 3, 4):
                    assert up.up.q == int(len(clk_rises) == 4), (period, len(clk_rises))
            if edge.level == 1 and edge.name == "p2" and port.prst.q:
                released = edge.time
        after = [t for t in run.timeline.clocks["p2"].rises if t > clk_rises[2]]
        assert released == after[1], (period, released, after[:2])
        run.run_clk(40)
        assert run.m.in_trig[2] == 2, period
        assert [ev.fate for ev in port.events] == ["delivered", "delivered"]
