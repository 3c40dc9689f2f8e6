"""Top-level bench of xtrig_matrix: clk_i and every async port's clock on one timeline, event
trains on every port, external input changes at arbitrary times, the register port, every
output compared with the matrix model at every edge of its clock, latencies measured from each
event's port cycle to the output pulse it causes, and the delivered/merged accounting."""

import random

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import Timer

from cdc_bench import EventTrain, Mismatch, MultiClockBench
from cdc_clocks import DriftClock, FixedClock, Timeline, ratio_name
from reset_table import ResetTable
from xtrig_model import defs as D
from xtrig_model.matrix import Access, Matrix

CLK_PERIOD = 2000
REQ_LAYOUT = [("req", 1), ("we", 1), ("addr", 16), ("wdata", 32), ("id", 4)]
RSP_LAYOUT = [("rvalid", 1), ("rdata", 32), ("id", 4), ("err", 1)]


def pack(layout, values: dict) -> int:
    word = 0
    for name, width in layout:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(layout, word: int) -> dict:
    out = {}
    for name, width in reversed(layout):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


class Latencies:
    """Latency of every event to each output pulse it causes, by path and clock ratio."""

    def __init__(self):
        self.rows = {}  # (class, src clock, dst clock) -> [count, max ps, max fraction]
        self.misses = []

    def add(self, cls: str, src: str, dst: str, latency: int, target: int, spec: int):
        row = self.rows.setdefault((cls, src, dst), [0, 0, 0.0, (0, target)])
        row[0] += 1
        row[1] = max(row[1], latency)
        if latency / target > row[2]:
            row[2] = latency / target
            row[3] = (latency, target)
        if latency > target:
            self.misses.append(f"{cls} {src}->{dst}: {latency} ps above the target {target} ps")
        if latency > spec:
            self.misses.append(f"{cls} {src}->{dst}: {latency} ps above the specified "
                               f"{spec} ps")

    def by_class(self) -> dict:
        out = {}
        for (cls, src, dst), (count, worst, frac, (at, target)) in self.rows.items():
            key = f"{cls} {src}->{dst}"
            out[key] = {"count": count, "max_ps": worst, "max_of_target": round(frac, 3),
                        "worst_ps": at, "target_ps": target}
        return out


class TopEnv:
    def __init__(self, dut, params: D.Params, clocks: dict, seed: int,
                 watchdog_edges: int = 3_000_000):
        """`clocks`: port -> ("fixed", period) or ("drift", start half, low, high)."""
        self.dut = dut
        self.p = params
        self.rng = random.Random(seed)
        self.model = Matrix(params)
        base = int(cocotb.utils.get_sim_time("ps")) + 1000
        clock_list = [FixedClock("clk", CLK_PERIOD, base + 101)]
        self.port_clock = {}
        for k in range(params.PORTS):
            if not params.is_async(k):
                continue
            kind = clocks[k]
            phase = base + self.rng.randint(1, 3000)
            if kind[0] == "fixed":
                clock_list.append(FixedClock(f"p{k}", kind[1], phase))
            else:
                _, start, low, high = kind
                clock_list.append(DriftClock(f"p{k}", start, low, high, step=3, every=6,
                                             seed=seed + k, phase=phase))
            self.port_clock[k] = kind
        self.timeline = Timeline(clock_list)
        pins = {"clk": dut.clk_i}
        for k in self.port_clock:
            pins[f"p{k}"] = getattr(dut, f"pclk{k}_i")
        self.bench = MultiClockBench(dut, self.timeline, pins, watchdog_edges)
        self.errors = []
        self.trains = {}
        for k in range(params.PORTS):
            self.trains[k] = [EventTrain(self.rng, "pulse", mean_gap=14, burst=0.25),
                              EventTrain(self.rng, "level", mean_gap=60, mean_high=25)]
            for train in self.trains[k]:
                train.enabled = False
        self.script = {k: [] for k in range(params.PORTS)}  # (trig, fault) per cycle first
        self.pin_trig = [0] * params.PORTS
        self.pin_fault = [0] * params.PORTS
        self.port_rst = (1 << params.PORTS) - 1
        self.port_rst_release = {}
        self.rst_release_at = None
        self.ext = [0] * max(params.EXT_IN, 1)
        self.queue = []
        self.in_flight = None
        self.read_results = {}
        self.tag = 0
        self.latencies = Latencies()
        self.pulses_seen = 0
        self.compare = False
        self.port_seen = set()
        # Pins of a port forced to a level: port -> [trig, fault], None for the train's.
        self.hold = {}
        self.tables = {k: ResetTable(self.timeline, port) for k, port in self.model.ports.items()}
        self.bench.on_rise["clk"] = self._clk_rise
        self.bench.on_fall["clk"] = self._clk_fall
        for k in self.port_clock:
            self.bench.on_rise[f"p{k}"] = lambda t, k=k: self._port_rise(k, t)
            self.bench.on_fall[f"p{k}"] = lambda t, k=k: self._port_fall(k, t)
        self.bench.on_event["ext"] = self._ext_event
        self.bench.on_event["port_rst"] = lambda t, payload: self.port_reset_now(*payload)
        self.bench.on_event["rst"] = lambda t, cycles: self.matrix_reset_now(cycles)
        self.bench.on_event["port_pulse"] = lambda t, payload: self.port_pulse_now(t, *payload)
        self.bench.on_event["port_pulse_up"] = lambda t, payload: self.port_pulse_end(*payload)

    def error(self, message: str):
        if len(self.errors) < 12:
            self.dut._log.error(message)
        self.errors.append(message)

    def clock_name(self, k: int) -> str:
        """Ratio of a port's clock to clk_i (f(port):f(clk_i)), or "clk_i"."""
        if k not in self.port_clock:
            return "clk_i"
        kind = self.port_clock[k]
        if kind[0] == "fixed":
            return ratio_name(CLK_PERIOD, kind[1])
        return f"drift {ratio_name(CLK_PERIOD, 2 * kind[3])}..{ratio_name(CLK_PERIOD, 2 * kind[2])}"

    # -- start and resets -------------------------------------------------------------------------
    async def start(self, first: bool = True):
        dut = self.dut
        self.bench.init_clocks()
        for k in range(16):
            getattr(dut, f"pclk{k}_i").value = Immediate(0)
        if first:
            # Resets high at time 0, then a real falling edge: the random initial state of
            # every flop is reset at once, before any clock edge.
            dut.rst_ni.value = Immediate(1)
            dut.port_rst_ni.value = Immediate(self.port_rst)
            for handle in (dut.port_trig_i, dut.port_fault_i, dut.ext_i, dut.slv_req_i):
                handle.value = Immediate(0)
            await Timer(500, unit="ps")
        else:
            # A new case: every pin to the values this bench and its model start from.
            for handle in (dut.port_trig_i, dut.port_fault_i, dut.ext_i, dut.slv_req_i):
                handle.value = 0
            dut.port_rst_ni.value = self.port_rst
            await Timer(100, unit="ps")
        self.bench.now = int(cocotb.utils.get_sim_time("ps"))
        self.timeline.last_time = self.bench.now
        self.matrix_reset_now(3)
        self.compare = True
        await self.bench.run_for("clk", 6)

    def matrix_reset_now(self, cycles: int):
        """rst_ni low now (asynchronously), released at a clk_i falling edge after `cycles`."""
        self.dut.rst_ni.value = 0
        self.model.rst_assert()
        self.queue = []
        self.in_flight = None
        self.rst_release_at = self.bench.rise_count["clk"] + cycles

    def port_reset_now(self, k: int, cycles: int):
        """port_rst_ni[k] low now, released at a falling edge of its clock after `cycles`."""
        if k in self.tables:
            self.tables[k].at_assert(self.bench.now)
        self.port_rst &= ~(1 << k)
        self.dut.port_rst_ni.value = self.port_rst
        if k in self.model.ports:
            self.model.port_rst_assert(k)
        self.port_rst_release[k] = self.bench.rise_count[f"p{k}"] + cycles

    def port_pulse_now(self, time: int, k: int, width: int, held=None):
        """port_rst_ni[k] low now for `width` ps, released at that time (on no clock edge);
        `held`: (kind, case) of a pin held high across it."""
        self.tables[k].at_assert(time)
        self.port_rst &= ~(1 << k)
        self.dut.port_rst_ni.value = self.port_rst
        self.model.port_rst_assert(k)
        self.timeline.add_event(time + width, "port_pulse_up", (k, held))

    def port_pulse_end(self, k: int, held):
        self.port_rst |= 1 << k
        self.dut.port_rst_ni.value = self.port_rst
        self.model.port_rst_release(k)
        if held is not None:
            self.tables[k].hold_across(*held)

    # -- clk_i ------------------------------------------------------------------------------------
    def _clk_rise(self, time: int):
        model = self.model
        if self.compare:
            self._compare_clk(time)
        model.clk_edge(time)
        if self.in_flight is not None and model.rst:
            # The access presented in this cycle was registered (the grant was high).
            if model.req_reg is self.in_flight:
                self.in_flight = None

    def _compare_clk(self, time: int):
        dut = self.dut
        model = self.model
        p = self.p
        cycle = model.cycle
        got = int(dut.port_trig_o.value)
        for j in range(p.PORTS):
            if p.is_async(j):
                continue
            bit = (got >> j) & 1
            want = model.sc_trig_o(j) if model.rst else 0
            if bit != want:
                self.error(f"cycle {cycle}: port_trig_o[{j}] {bit}, model {want}")
            if bit and want:
                self._pulse(model.outs[j].pin_token, j, model.clk_rises[-1])
        got_ext = int(dut.ext_o.value)
        if not p.EXT_OUT and got_ext:
            self.error(f"cycle {cycle}: ext_o {got_ext} at EXT_OUT 0 (driven 0)")
        if p.EXT_OUT:
            for e in range(p.EXT_OUT):
                want = model.ext_o(e) if model.rst else 0
                if (got_ext >> e) & 1 != want:
                    self.error(f"cycle {cycle}: ext_o[{e}] {(got_ext >> e) & 1}, model {want}")
        pins = (int(dut.fault_o.value), int(dut.irq_o.value), int(dut.slv_gnt_o.value))
        want_pins = (model.fault_pin, model.irq_pin, model.gnt_pin()) if model.rst else (0, 0, 0)
        if pins != want_pins:
            self.error(f"cycle {cycle}: fault_o/irq_o/slv_gnt_o {pins}, model {want_pins}")
        rsp = unpack(RSP_LAYOUT, int(dut.slv_rsp_o.value))
        want = model.response(cycle) if model.rst else None
        if want is None:
            if rsp != {"rvalid": 0, "rdata": 0, "id": 0, "err": 0}:
                self.error(f"cycle {cycle}: unexpected response {rsp}")
        else:
            expect = {"rvalid": 1, "rdata": want.rdata, "id": want.id, "err": want.err}
            if rsp != expect:
                self.error(f"cycle {cycle}: response to {want.tag} {rsp}, model {expect}")
            self.read_results[want.tag] = (rsp["rdata"], rsp["err"])

    def _clk_fall(self, time: int):
        dut = self.dut
        model = self.model
        if self.rst_release_at is not None and \
                self.bench.rise_count["clk"] >= self.rst_release_at:
            dut.rst_ni.value = 1
            model.rst_release()
            self.rst_release_at = None
        changed = False
        for k in range(self.p.PORTS):
            if not self.p.is_async(k):
                changed |= self._next_pins(k)
        if changed:
            self._drive_port_pins()
        access = None
        if self.in_flight is not None:
            access = self.in_flight
        elif self.queue and model.rst and model.gnt:
            access = self.queue.pop(0)
            self.in_flight = access
        model.req_pins = access
        if access is None:
            dut.slv_req_i.value = 0
        else:
            dut.slv_req_i.value = pack(REQ_LAYOUT, {"req": 1, "we": int(access.write),
                                                    "addr": access.addr,
                                                    "wdata": access.wdata, "id": access.id})

    # -- port domains -----------------------------------------------------------------------------
    def _next_pins(self, k: int) -> bool:
        if self.script[k]:
            trig, fault = self.script[k].pop(0)
        else:
            trig = self.trains[k][0].next()
            fault = self.trains[k][1].next()
        forced = self.hold.get(k, (None, None))
        trig = trig if forced[0] is None else forced[0]
        fault = fault if forced[1] is None else forced[1]
        changed = (trig, fault) != (self.pin_trig[k], self.pin_fault[k])
        self.pin_trig[k] = trig
        self.pin_fault[k] = fault
        if k in self.model.ports:
            self.model.ports[k].pins = [trig, fault]
        else:
            self.model.sc_pins[k] = [trig, fault]
        return changed

    def _drive_port_pins(self):
        self.dut.port_trig_i.value = sum(b << k for k, b in enumerate(self.pin_trig))
        self.dut.port_fault_i.value = sum(b << k for k, b in enumerate(self.pin_fault))

    def _port_rise(self, k: int, time: int):
        model = self.model
        port = model.ports[k]
        # Port flops are reset through prst_n, a synchronizer output: in a simulation from
        # random initial state, one that starts low has no falling edge, and the flops behind
        # it take their reset values only at the first port edge. Compare from the second.
        first_edge = k not in self.port_seen
        self.port_seen.add(k)
        if self.compare and not first_edge:
            bit = (int(self.dut.port_trig_o.value) >> k) & 1
            want = port.trig_o
            if bit != want:
                self.error(f"{time} ps: port_trig_o[{k}] {bit}, model {want}")
            if bit and want:
                self._pulse(port.trig_token, k, port.rises[-1])
        model.port_edge(k, time)
        self.tables[k].after_port_edge(time)

    def _port_fall(self, k: int, time: int):
        if k in self.port_rst_release and \
                self.bench.rise_count[f"p{k}"] >= self.port_rst_release[k]:
            self.port_rst |= 1 << k
            self.dut.port_rst_ni.value = self.port_rst
            self.model.port_rst_release(k)
            del self.port_rst_release[k]
        if self._next_pins(k):
            self._drive_port_pins()

    def _ext_event(self, time: int, payload):
        e, value = payload
        self.ext[e] = value
        self.model.ext_pins[e] = value
        self.dut.ext_i.value = sum(b << i for i, b in enumerate(self.ext))

    # -- latency ----------------------------------------------------------------------------------
    def _pulse(self, token, j: int, start: int):
        """An output pulse of port j whose cycle began at `start`: latency of its events."""
        self.pulses_seen += 1
        if token is None or not token.idle:
            return
        tl = self.timeline
        for ev in token.events:
            if not ev.idle:
                continue
            k = ev.port
            src_async = k in self.port_clock
            dst_async = j in self.port_clock
            latency = start - ev.start
            tc = tl.max_period("clk", ev.start, start)
            ts = tl.max_period(f"p{k}", ev.start, start) if src_async else tc
            td = tl.max_period(f"p{j}", ev.start, start) if dst_async else tc
            if not src_async and not dst_async:
                cls, target, spec = "same->same", 3 * tc, 2 * tc
            else:
                cls = ("async" if src_async else "same") + "->" + \
                    ("async" if dst_async else "same")
                target = 3 * ts + 3 * tc + 3 * td
                spec = {"async->async": 2 * ts + 3 * tc + 3 * td,
                        "same->async": 2 * tc + 3 * td,
                        "async->same": 2 * ts + 3 * tc}[cls]
            self.latencies.add(cls, self.clock_name(k), self.clock_name(j), latency, target,
                               spec)

    # -- traffic control --------------------------------------------------------------------------
    def traffic(self, on: bool, ports=None):
        for k in (range(self.p.PORTS) if ports is None else ports):
            for train in self.trains[k]:
                train.enabled = on

    def schedule_ext(self, duration_ps: int, mean_gap_ps: int = 20000, short: float = 0.3):
        """Random changes of every external input over the next `duration_ps`: a change after
        a random gap; with probability `short` a glitch (back after a few hundred ps)."""
        for e in range(self.p.EXT_IN):
            time = self.bench.now
            level = self.ext[e]
            while True:
                time += self.rng.randint(mean_gap_ps // 4, mean_gap_ps * 2)
                if time > self.bench.now + duration_ps:
                    break
                level ^= 1
                self.timeline.add_event(time, "ext", (e, level))
                if self.rng.random() < short:
                    time += self.rng.randint(100, 5000)
                    level ^= 1
                    self.timeline.add_event(time, "ext", (e, level))

    async def cycles(self, count: int):
        await self.bench.run_for("clk", count)

    def idle_crossings(self) -> bool:
        model = self.model
        for k, port in model.ports.items():
            if port.pend or not port.cross_in.src_ready() or port.cross_in.req_s.q:
                return False
            if not port.cross_out.src_ready():
                return False
        for st in model.outs.values():
            if st.timer or st.opend:
                return False
        if any(self.script.values()):
            return False
        return all(not t.level for trains in self.trains.values() for t in trains)

    async def drain(self):
        """Stop the trains, wait until every crossing, delay and pending output is idle."""
        self.traffic(False)
        await self.bench.run_until(self.idle_crossings, limit_edges=200_000)
        await self.cycles(8)

    # -- register port ----------------------------------------------------------------------------
    def _queue(self, write: bool, addr: int, wdata: int = 0) -> int:
        self.tag += 1
        self.queue.append(Access(write, addr, wdata, self.tag & 0xF, self.tag))
        return self.tag

    def present_next(self, write: bool, addr: int, wdata: int = 0):
        """Queue an access for the next clk_i falling edge (with whatever script entries are
        queued for the same edge): its S1 cycle is the map stage of a same-clock port event
        scripted for that edge."""
        if self.queue or self.in_flight is not None:
            raise Mismatch("present_next with accesses still queued")
        return self._queue(write, addr, wdata)

    async def write(self, addr: int, wdata: int):
        self._queue(True, addr, wdata)
        await self.bench.run_until(lambda: not self.queue and self.in_flight is None,
                                   limit_edges=5000)

    async def read(self, addr: int):
        """A register read: the design's (rdata, err), compared with the model's."""
        tag = self._queue(False, addr)
        await self.bench.run_until(lambda: tag in self.read_results, limit_edges=5000)
        return self.read_results.pop(tag)

    async def commit(self, cfg: D.Config, offsets=None):
        words = D.cfg_words(self.p, cfg)
        for offset, word in words.items():
            if offsets is None or offset in offsets:
                await self.write(D.CFG_STAGED + offset, word)
        await self.write(D.REG_COMMAND, D.CMD_COMMIT)

    async def read_log(self):
        """Every valid entry, words 0 to 3 and the merged-count words of the ports."""
        words = 4 + (self.p.PORTS + 3) // 4
        for index in range(len(self.model.log)):
            for word in range(words):
                await self.read(D.LOG_BASE + D.ENTRY_WORDS * index + word)

    async def read_counters(self) -> dict:
        """IN_COUNT, IN_MERGED and OUT_COUNT of every port and output, as the design shows
        them (each compared with the model)."""
        p = self.p
        out = {"in_trig": [], "in_fault": [], "in_merged": [], "out": {}}
        for k in range(p.PORTS):
            word, _ = await self.read(D.REG_IN_COUNT0 + k)
            out["in_trig"].append(word & 0xFFFF)
            out["in_fault"].append(word >> 16)
        for k in range(0, p.PORTS, 2):
            word, _ = await self.read(D.REG_IN_MERGED0 + k // 2)
            out["in_merged"].append(word & 0xFFFF)
            if k + 1 < p.PORTS:
                out["in_merged"].append(word >> 16)
        for j in range(p.PORTS):
            word, _ = await self.read(D.REG_OUT_COUNT0 + j)
            out["out"][j] = (word & 0xFFFF, word >> 16)
        for e in range(p.EXT_OUT):
            word, _ = await self.read(D.REG_OUT_COUNT_EXT0 + e)
            out["out"][D.EXT_OUT_BASE + e] = (word & 0xFFFF, word >> 16)
        for code in range(D.NUM_CODES):
            await self.read(D.REG_FAULT_COUNT0 + code)
        await self.read(D.REG_STATUS)
        await self.read(D.REG_FAULT_STICKY)
        await self.read(D.REG_FIRST_VALID)
        for k in range(p.PORTS):
            await self.read(D.REG_FIRST_TIME_LO0 + k)
            await self.read(D.REG_FIRST_TIME_HI)
        return out

    def check(self, what: str):
        if self.model.errors:
            raise Mismatch(f"{what}: model: {self.model.errors[:3]}")
        if self.errors:
            raise Mismatch(f"{what}: {len(self.errors)} mismatches, first: {self.errors[0]}")
        if self.latencies.misses:
            raise Mismatch(f"{what}: latency misses: {self.latencies.misses[:3]}")
