"""Unit bench of the port front ends: the input side (in flops, edge detect, merge, in
crossing) and the output side (one-shot, delay, output stage, out crossing) of an async port
and of a same-clock port, and the port reset bridge, at clock ratios from 1:4 to 4:1 and
drifting, every output compared with the model at every edge of its clock."""

import os
import random

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import Timer

from cdc_bench import EventTrain, Mismatch, MultiClockBench, write_figures
from cdc_clocks import DriftClock, FixedClock, Timeline
from reset_table import ResetTable
from xtrig_model.units import PortUnitModel

CLK_PERIOD = 2000
FIGURES = os.environ.get("XTRIG_PORT_FIGURES")
DELAYS = (0, 0, 1, 2, 3, 7, 255)


class PortEnv:
    def __init__(self, dut, port_clock, seed: int):
        self.dut = dut
        self.rng = random.Random(seed)
        base = int(cocotb.utils.get_sim_time("ps")) + 1000
        port_clock.next_time += base
        self.timeline = Timeline([FixedClock("clk", CLK_PERIOD, base + 77), port_clock])
        self.bench = MultiClockBench(dut, self.timeline, {"clk": dut.clk_i, "p": dut.pclk_i})
        self.model = PortUnitModel()
        self.errors = []
        self.trains_a = [EventTrain(self.rng, "pulse", mean_gap=10, burst=0.3),
                         EventTrain(self.rng, "level", mean_gap=40, mean_high=20)]
        self.trains_s = [EventTrain(self.rng, "pulse", mean_gap=10, burst=0.3),
                         EventTrain(self.rng, "level", mean_gap=40, mean_high=20)]
        self.req_rate = 0.15
        self.rearm_rate = 0.01
        self.delay_change = 0.01
        self.observed = {"delivered_a": 0, "merged_a": 0, "max_merged": 0, "fired": [0, 0],
                         "out_merged": [0, 0], "pulses_a": 0}
        self.rst_release = None
        self.port_rst_release = None
        self.port_seen = False
        self.hold = [None, None]  # trig, fault of port a forced to a level (None: the train)
        self.table = ResetTable(self.timeline, self.model.port)
        self.pulse_hold = None  # (kind, case) of a pin held high across the current pulse
        self.bench.on_rise["clk"] = self._clk_rise
        self.bench.on_fall["clk"] = self._clk_fall
        self.bench.on_rise["p"] = self._p_rise
        self.bench.on_fall["p"] = self._p_fall
        self.bench.on_event["port_rst"] = lambda t, cycles: self.port_reset_now(cycles)
        self.bench.on_event["rst"] = lambda t, cycles: self.reset_now(cycles)
        self.bench.on_event["prst_pulse"] = lambda t, width: self.port_pulse_now(t, width)
        self.bench.on_event["prst_up"] = lambda t, _: self.port_pulse_end()

    def error(self, message: str):
        if len(self.errors) < 10:
            self.dut._log.error(message)
        self.errors.append(message)

    async def start(self, first: bool):
        dut = self.dut
        self.bench.init_clocks()
        if first:
            dut.rst_ni.value = Immediate(1)
            dut.port_rst_ni.value = Immediate(1)
        for name in ("trig_a_i", "fault_a_i", "trig_s_i", "fault_s_i", "rearm_i", "req_a_i",
                     "delay_a_i", "oneshot_a_i", "req_s_i", "delay_s_i", "oneshot_s_i"):
            getattr(dut, name).value = Immediate(0)
        await Timer(500, unit="ps")
        self.bench.now = int(cocotb.utils.get_sim_time("ps"))
        self.timeline.last_time = self.bench.now
        self.reset_now(3)
        await self.bench.run_for("clk", 6)

    def reset_now(self, cycles: int):
        self.dut.rst_ni.value = 0
        self.model.m.rst_assert()
        self.model.sc_events = []
        self.rst_release = self.bench.rise_count["clk"] + cycles

    def port_reset_now(self, cycles: int):
        self.table.at_assert(self.bench.now)
        self.dut.port_rst_ni.value = 0
        self.model.m.port_rst_assert(0)
        self.port_rst_release = self.bench.rise_count["p"] + cycles

    def port_pulse_now(self, time: int, width: int):
        """port_rst_ni low now for `width` ps (released at that time, on no clock edge)."""
        self.table.at_assert(time)
        self.dut.port_rst_ni.value = 0
        self.model.m.port_rst_assert(0)
        self.timeline.add_event(time + width, "prst_up")

    def port_pulse_end(self):
        self.dut.port_rst_ni.value = 1
        self.model.m.port_rst_release(0)
        if self.pulse_hold is not None:
            self.table.hold_across(*self.pulse_hold)
        self.pulse_hold = None

    # -- clk_i ------------------------------------------------------------------------------
    def _clk_rise(self, time: int):
        dut = self.dut
        model = self.model
        m = model.m
        flops = (int(dut.port_up_o.value), int(dut.spent_a_o.value), int(dut.spent_s_o.value),
                 int(dut.trig_s_o.value))
        want = (model.port_up(), m.outs[0].spent, m.outs[1].spent, m.outs[1].pin) \
            if m.rst else (0, 0, 0, 0)
        if flops != want:
            self.error(f"{time} ps: port_up/spent_a/spent_s/trig_s {flops}, model {want}")
        comb = {"evt_a": int(dut.evt_a_o.value), "merged_a": int(dut.merged_a_o.value),
                "evt_s": int(dut.evt_s_o.value), "merged_s": int(dut.merged_s_o.value),
                "fired0": int(dut.fired_a_o.value), "merged0": int(dut.out_merged_a_o.value),
                "fired1": int(dut.fired_s_o.value), "merged1": int(dut.out_merged_s_o.value)}
        out = model.clk_edge(time)
        if out is None:
            return
        want_comb = {key: out[key] for key in comb}
        if comb != want_comb:
            self.error(f"{time} ps: {comb}, model {want_comb}")
        self.observed["delivered_a"] += bin(comb["evt_a"]).count("1")
        self.observed["merged_a"] += comb["merged_a"]
        self.observed["max_merged"] = max(self.observed["max_merged"], comb["merged_a"])
        for slot in (0, 1):
            self.observed["fired"][slot] += comb[f"fired{slot}"]
            self.observed["out_merged"][slot] += comb[f"merged{slot}"]

    def _clk_fall(self, time: int):
        dut = self.dut
        model = self.model
        rng = self.rng
        if self.rst_release is not None and self.bench.rise_count["clk"] >= self.rst_release:
            dut.rst_ni.value = 1
            model.m.rst_release()
            self.rst_release = None
        trig, fault = self.trains_s[0].next(), self.trains_s[1].next()
        dut.trig_s_i.value = trig
        dut.fault_s_i.value = fault
        model.m.sc_pins[1] = [trig, fault]
        for slot, name in ((0, "a"), (1, "s")):
            req = int(rng.random() < self.req_rate)
            model.req[slot] = req
            getattr(dut, f"req_{name}_i").value = req
            if rng.random() < self.delay_change:
                model.cfg.out_delay[slot] = rng.choice(DELAYS)
                model.cfg.out_oneshot[slot] = int(rng.random() < 0.3)
                getattr(dut, f"delay_{name}_i").value = model.cfg.out_delay[slot]
                getattr(dut, f"oneshot_{name}_i").value = model.cfg.out_oneshot[slot]
        rearm = int(rng.random() < self.rearm_rate)
        model.rearm = rearm
        dut.rearm_i.value = rearm

    # -- port clock ---------------------------------------------------------------------------
    def _p_rise(self, time: int):
        dut = self.dut
        port = self.model.port
        got = (int(dut.trig_a_o.value), int(dut.prst_no.value))
        want = (port.trig_o, port.prst.q)
        # Flops behind prst_no (a synchronizer output) that starts low from random initial
        # state see no falling edge: they take their reset values at the first port edge.
        first_edge = not self.port_seen
        self.port_seen = True
        if got != want and not (first_edge and got[1] == want[1]):
            self.error(f"{time} ps: trig_a_o/prst_no {got}, model {want}")
        self.observed["pulses_a"] += got[0]
        self.model.m.port_edge(0, time)
        self.table.after_port_edge(time)

    def _p_fall(self, time: int):
        dut = self.dut
        if self.port_rst_release is not None and \
                self.bench.rise_count["p"] >= self.port_rst_release:
            dut.port_rst_ni.value = 1
            self.model.m.port_rst_release(0)
            self.port_rst_release = None
        trig, fault = self.trains_a[0].next(), self.trains_a[1].next()
        trig = trig if self.hold[0] is None else self.hold[0]
        fault = fault if self.hold[1] is None else self.hold[1]
        dut.trig_a_i.value = trig
        dut.fault_a_i.value = fault
        self.model.port.pins = [trig, fault]

    # -- running ------------------------------------------------------------------------------
    def traffic(self, on: bool):
        for train in self.trains_a + self.trains_s:
            train.enabled = on
        self.req_rate = 0.15 if on else 0.0
        self.rearm_rate = 0.01 if on else 0.0

    def idle(self) -> bool:
        m = self.model.m
        port = self.model.port
        trains = all(not t.level for t in self.trains_a + self.trains_s)
        return (trains and not port.pend and port.cross_in.src_ready()
                and not port.cross_in.req_s.q and port.cross_out.src_ready()
                and not m.outs[0].timer and not m.outs[0].opend and not m.outs[1].timer)

    async def drain(self):
        self.traffic(False)
        await self.bench.run_until(self.idle, limit_edges=400_000)
        await self.bench.run_for("clk", 8)

    def check(self, what: str, resets: bool = False):
        if self.errors:
            raise Mismatch(f"{what}: {len(self.errors)} mismatches, first: {self.errors[0]}")
        events = self.model.port.events
        fates = {}
        for ev in events:
            fates[ev.fate] = fates.get(ev.fate, 0) + 1
        if not resets:
            if set(fates) - {"delivered", "merged"}:
                raise Mismatch(f"{what}: events neither delivered nor merged: {fates}")
            seen = self.observed["delivered_a"] + self.observed["merged_a"]
            if seen != len(events):
                raise Mismatch(f"{what}: {len(events)} events, the design shows "
                               f"{self.observed['delivered_a']} delivered + "
                               f"{self.observed['merged_a']} merged")
        return fates


def port_clocks(seed: int) -> dict:
    rng = random.Random(seed)
    return {"1:4": FixedClock("p", 8002, 311), "4:1": FixedClock("p", 502, 311),
            "slow": FixedClock("p", int(CLK_PERIOD * rng.uniform(1.2, 3.5)) // 2 * 2, 311),
            "fast": FixedClock("p", int(CLK_PERIOD * rng.uniform(0.28, 0.8)) // 2 * 2, 311),
            "drift": DriftClock("p", 1000, 250, 4000, step=5, every=4, seed=seed, phase=311)}


_started = []


async def start(dut, clock, seed: int) -> PortEnv:
    env = PortEnv(dut, clock, seed)
    await env.start(first=not _started)
    _started.append(1)
    return env


@cocotb.test()
async def random_ratios(dut):
    """Random event trains into both input sides and random requests, delays, one-shot and
    REARM into both output sides, at 1:4, 4:1, a random slower and faster port clock and a
    drifting one."""
    figures = {}
    for index, (name, clock) in enumerate(port_clocks(5).items()):
        env = await start(dut, clock, 40 + index)
        env.traffic(True)
        # About 1,500 cycles of the slower of the two clocks.
        cycles = max(1500, 1500 * clock.nominal_period() // CLK_PERIOD)
        await env.bench.run_for("clk", cycles)
        await env.drain()
        fates = env.check(name)
        figures[name] = {"events": len(env.model.port.events), **fates,
                         "max_merged": env.observed["max_merged"],
                         "fired": env.observed["fired"], "out_merged": env.observed["out_merged"],
                         "pulses_a": env.observed["pulses_a"]}
    dut._log.info("%s", figures)
    if FIGURES:
        write_figures(FIGURES, {"random_ratios": figures})


@cocotb.test()
async def merge_saturation(dut):
    """A port clock 128 times clk_i's (16 ps) with both kinds pulsing every other cycle: the
    merged count of a transfer reaches 255 and holds there."""
    env = await start(dut, FixedClock("p", 16, 5), 50)
    for train in env.trains_a:
        train.kind = "pulse"
        train.mean_gap = 1
        train.burst = 1.0
        train.long_high = 0.0
    env.traffic(True)
    target = env.bench.rise_count["clk"] + 40
    await env.bench.run_until(lambda: env.bench.rise_count["clk"] >= target,
                              limit_edges=100_000)
    await env.drain()
    # A saturated count means "255 or more": the accounting is no longer exact (specified).
    env.check("merge_saturation", resets=True)
    if env.observed["max_merged"] != 255:
        raise Mismatch(f"merge_saturation: largest merged count {env.observed['max_merged']}")


@cocotb.test()
async def resets_in_operation(dut):
    """port_rst_ni pulses of 1 to 12 port cycles at random times (some between two clk_i
    edges) and rst_ni pulses, during traffic: prst_no, port_up_o and every output in lockstep
    with the model; afterwards every event is delivered or merged (no hang)."""
    for index, name in enumerate(("fast", "slow", "drift")):
        env = await start(dut, port_clocks(6)[name], 60 + index)
        rng = env.rng
        env.traffic(True)
        for step in range(20):
            await env.bench.run_for("clk", rng.randint(5, 60))
            when = env.bench.now + rng.randint(1, 3000)
            if step % 5 == 4:
                env.timeline.add_event(when, "rst", rng.randint(1, 3))
            else:
                env.timeline.add_event(when, "port_rst", rng.randint(1, 12))
        await env.bench.run_for("clk", 40)
        await env.drain()
        env.check(name, resets=True)
        env.table.check(name)
        before = len(env.model.port.events)
        env.traffic(True)
        await env.bench.run_for("clk", 300)
        await env.drain()
        late = env.model.port.events[before:]
        if not late or any(ev.fate not in ("delivered", "merged") for ev in late):
            raise Mismatch(f"{name}: events after the last reset not all delivered or merged")
        env.check(name, resets=True)


# -- a pin held high across a short port reset --------------------------------------------------
HELD_PERIODS = (500, 1000, 4000, 8000)  # 4:1, 2:1, 1:2, 1:4 against clk_i's 2000 ps
HELD_WIDTHS = (100, 1000, 3000, 4000)  # ps
HELD_PHASES = (1, 650, 1300, 1950)  # ps after a clk_i rising edge


async def at_clk_rise(env: PortEnv):
    """Run until just after the next rising edge of clk_i; returns its time."""
    count = env.bench.rise_count["clk"]
    await env.bench.run_until(lambda: env.bench.rise_count["clk"] > count, limit_edges=100)
    return env.timeline.clocks["clk"].rises[-1]


async def pulse(env: PortEnv, width: int, phase: int, hold_kind=None, case: str = ""):
    """One port_rst_ni pulse of `width` ps, `phase` ps after a clk_i rising edge, with pin
    `hold_kind` (or none) held high across it; returns when the port is up again and the
    domain out of reset."""
    rise = await at_clk_rise(env)
    env.pulse_hold = None if hold_kind is None else (hold_kind, case)
    env.timeline.add_event(rise + phase, "prst_pulse", width)
    await env.bench.run_until(lambda: env.bench.now > rise + phase + width, limit_edges=2000)
    if not await env.bench.run_until(lambda: env.model.prst_n() and env.model.port_up(),
                                     limit_edges=2000, must=False):
        raise Mismatch(f"{case}: the port is not up again")


async def held_one(env: PortEnv, kind: int, width: int, phase: int, case: str):
    """The review's case: the pin high (its event delivered, the crossing idle), a pulse, and
    exactly one event after it, delivered; the design shows exactly the model's deliveries."""
    port = env.model.port
    rise = len(port.events)
    env.hold[kind] = 1
    if not await env.bench.run_until(lambda: len(port.events) > rise
                                     and port.events[-1].fate is not None and env.idle(),
                                     limit_edges=20_000, must=False):
        raise Mismatch(f"the pin's event before the reset not delivered: "
                       f"{[(ev.kind, ev.fate) for ev in port.events[rise:]]}")
    before = len(port.events)
    shown = env.observed["delivered_a"] + env.observed["merged_a"]
    await pulse(env, width, phase, kind, case)
    if not await env.bench.run_until(lambda: len(port.events) > before and env.idle()
                                     and port.events[-1].fate is not None,
                                     limit_edges=20_000, must=False):
        raise Mismatch(f"no event delivered after the reset: "
                       f"{[(ev.kind, ev.fate) for ev in port.events[before:]]}")
    await env.bench.run_for("clk", 4)
    new = port.events[before:]
    if len(new) != 1 or new[0].kind != kind or new[0].fate != "delivered":
        raise Mismatch(f"{case}: model events after the reset "
                       f"{[(ev.kind, ev.fate) for ev in new]}, one delivered expected")
    got = env.observed["delivered_a"] + env.observed["merged_a"] - shown
    if got != 1:
        raise Mismatch(f"{case}: the design delivered {got} events after the reset, the model 1")
    env.hold[kind] = 0
    await env.bench.run_for("clk", 3)
    if env.errors:
        raise Mismatch(f"{case}: {len(env.errors)} mismatches, first: {env.errors[0]}")


@cocotb.test()
async def reset_held_pin(dut):
    """A pin held high across a short port reset (port clocks 500, 1000, 4000 and 8000 ps,
    pulses of 100, 1000, 3000 and 4000 ps at four phases against clk_i): the event when the
    domain leaves reset is delivered exactly once, in lockstep with the model."""
    figures = {}
    for index, period in enumerate(HELD_PERIODS):
        env = await start(dut, FixedClock("p", period, 311 + 97 * index), 70 + index)
        env.traffic(False)
        # Both pins low (whatever the trains were doing), the crossing idle.
        env.hold = [0, 0]
        await env.bench.run_for("p", 4)
        await env.bench.run_until(env.idle, limit_edges=20_000)
        count = 0
        for width in HELD_WIDTHS:
            for step, phase in enumerate(HELD_PHASES):
                kind = (step + index) % 2
                case = (f"port {period} ps, pulse {width} ps at +{phase} ps, "
                        f"{('trig', 'fault')[kind]} held")
                try:
                    await held_one(env, kind, width, phase, case)
                except Mismatch as exc:
                    raise Mismatch(f"{case}: {exc}") from None
                count += 1
        fates = env.table.check(f"reset_held_pin {period} ps")
        figures[str(period)] = {"resets": count, **fates}
    dut._log.info("%s", figures)
    if FIGURES:
        write_figures(FIGURES, {"reset_held_pin": figures})


@cocotb.test()
async def reset_pulse_sweep(dut):
    """Random port reset pulses (50 ps to 20 ns, log-uniform, at a random phase against
    clk_i) during traffic at 1:4 and 4:1, half of them with a pin held high across: every
    event has the fate of its row of the reset table, the held pin's event is delivered, and
    the design's deliveries and merges add up to the model's."""
    figures = {}
    for index, period in enumerate((8000, 500)):
        env = await start(dut, FixedClock("p", period, 517 + 131 * index), 80 + index)
        rng = env.rng
        env.traffic(True)
        for step in range(40):
            await env.bench.run_for("clk", rng.randint(3, 40))
            width = int(50 * 400 ** rng.random())
            phase = rng.randint(1, CLK_PERIOD - 1)
            kind = rng.randint(0, 1) if step % 2 else None
            case = f"port {period} ps, reset {step}: {width} ps at +{phase} ps"
            if kind is not None:
                env.hold[kind] = 1
                await env.bench.run_for("p", rng.randint(0, 6))
            await pulse(env, width, phase, kind, case)
            if kind is not None:
                port = env.model.port
                since = env.table.held[-1][1]

                def held_event_fated():
                    after = [ev for ev in port.events[since:] if ev.kind == kind]
                    return bool(after) and after[0].fate is not None

                if not await env.bench.run_until(held_event_fated, limit_edges=20_000,
                                                 must=False):
                    raise Mismatch(f"{case}: the held pin's event never delivered")
                await env.bench.run_for("p", rng.randint(0, 6))
                env.hold[kind] = None
        await env.drain()
        fates = env.table.check(f"reset_pulse_sweep {period} ps")
        env.check(f"reset_pulse_sweep {period} ps", resets=True)
        shown = env.observed["delivered_a"] + env.observed["merged_a"]
        counted = fates.get("delivered", 0) + fates.get("merged", 0)
        if shown != counted:
            raise Mismatch(f"reset_pulse_sweep {period} ps: the design shows {shown} events "
                           f"delivered or merged, the model {counted}")
        figures[str(period)] = {"resets": 40, **fates, **env.table.rows}
    dut._log.info("%s", figures)
    if FIGURES:
        write_figures(FIGURES, {"reset_pulse_sweep": figures})
