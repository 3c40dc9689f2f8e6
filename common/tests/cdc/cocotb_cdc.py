"""Unit bench of cmn_sync and cmn_hs_cross: random clock ratios from 1:4 to 4:1 and drifting
clocks, every output compared with the model at every edge of its clock, every transfer
delivered once and in order, resets and clears of either side during traffic."""

import os
import random

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import Timer

from cdc_bench import DomainReset, Mismatch, MultiClockBench, write_figures
from cdc_clocks import DriftClock, FixedClock, Timeline, random_period, ratio_name
from cdc_model import HsCross, Sync

DST_PERIOD = 2000
DATA_W = 8
FIGURES = os.environ.get("CDC_FIGURES")


class CdcEnv:
    """The crossing between clock "src" and clock "dst" with both models in lockstep."""

    def __init__(self, dut, src_clock, dst_clock, seed: int, valid_rate: float = 0.5,
                 coincident: bool = False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.timeline = Timeline([src_clock, dst_clock], coincident)
        self.step_time = None  # time of the values below
        self.before = (0, 1)  # (req, ack) just before the current time
        self.bench = MultiClockBench(dut, self.timeline, {"src": dut.src_clk_i,
                                                          "dst": dut.dst_clk_i})
        self.sync0 = Sync(0)
        self.sync1 = Sync(1)
        self.cross = HsCross()
        self.errors = []
        self.history = []
        self.valid_rate = valid_rate
        self.queue = []  # items offered, oldest first
        self.next_item = 0
        self.delivered = []  # item numbers in order of delivery
        self.launch_time = {}
        self.latencies = []  # (launch to valid cycle start) in dst edges
        self.round_trips = []  # launch to ready again, in src cycles
        self.src_in = {"valid": 0, "data": 0, "clr": 0, "token": None}
        self.dst_in = {"clr": 0, "d": 0}
        self.src_cycle = 0
        self.last_launch_cycle = None
        self.offer = True
        self.src_clr_rate = 0.0
        self.dst_clr_rate = 0.0
        self.src_reset = DomainReset(self.bench, "src", dut.src_rst_ni,
                                     on_assert=self._src_reset_model)
        self.dst_reset = DomainReset(self.bench, "dst", dut.dst_rst_ni,
                                     on_assert=self._dst_reset_model)
        self.src_in_reset = False
        self.dst_in_reset = False
        self.dst_edges = 0
        self.bench.on_rise["src"] = self._src_rise
        self.bench.on_fall["src"] = self._src_fall
        self.bench.on_rise["dst"] = self._dst_rise
        self.bench.on_fall["dst"] = self._dst_fall
        self.bench.on_event["src_rst"] = lambda t, cycles: self.src_reset.assert_now(cycles)
        self.bench.on_event["dst_rst"] = lambda t, cycles: self.dst_reset.assert_now(cycles)
        self.bench.on_event["d"] = self._set_d

    def error(self, message: str):
        if len(self.errors) < 10:
            self.dut._log.error(message)
            if not self.errors:
                self.dut._log.error("history: %s", self.history[-12:])
        self.errors.append(message)

    # -- resets -----------------------------------------------------------------------------------
    def _src_reset_model(self):
        self.cross.src_reset()
        self.src_in_reset = True

    def _dst_reset_model(self):
        self.cross.dst_reset()
        self.sync0.reset()
        self.sync1.reset()
        self.dst_in_reset = True

    # -- source domain ----------------------------------------------------------------------------
    def _src_rise(self, time: int):
        dut = self.dut
        got = int(dut.src_ready_o.value)
        want = 0 if self.src_in_reset else self.cross.src_ready(self.src_in["clr"])
        if got != want:
            self.error(f"{time} ps: src_ready_o {got}, model {want}")
        if self.src_in_reset:
            return
        self.src_cycle += 1
        self._snapshot(time)
        self.history.append((time, "src", dict(self.src_in), self.cross.req, self.cross.ack_s.q,
                             self.cross.ack, self.cross.req_s.q))
        self.history = self.history[-40:]
        was_ready = self.cross.src_ready(self.src_in["clr"])
        launched = self.cross.src_edge(self.src_in["valid"], self.src_in["data"],
                                       self.src_in["token"], self.src_in["clr"],
                                       ack_in=self.before[1])
        if launched:
            item = self.queue.pop(0)
            self.launch_time[item] = time
            self.last_launch_cycle = self.src_cycle
        elif was_ready and self.last_launch_cycle is not None and not self.src_in["clr"]:
            self.round_trips.append(self.src_cycle - self.last_launch_cycle)
            self.last_launch_cycle = None

    def _src_fall(self, time: int):
        self.src_reset.at_fall()
        if not self.src_reset.active:
            self.src_in_reset = False
        dut = self.dut
        if self.offer and (self.queue or self.rng.random() < self.valid_rate):
            if not self.queue:
                self.queue.append(self.next_item)
                self.next_item += 1
        valid = int(bool(self.queue) and self.rng.random() < 0.9)
        data = self.queue[0] % (1 << DATA_W) if valid else self.rng.getrandbits(DATA_W)
        clr = int(self.rng.random() < self.src_clr_rate)
        self.src_in = {"valid": valid, "data": data, "clr": clr,
                       "token": self.queue[0] if valid else None}
        dut.src_valid_i.value = valid
        dut.src_data_i.value = data
        dut.src_clr_i.value = clr

    # -- destination domain -----------------------------------------------------------------------
    def _dst_rise(self, time: int):
        dut = self.dut
        got = (int(dut.sync0_q_o.value), int(dut.sync1_q_o.value))
        want = (self.sync0.q, self.sync1.q)
        if got != want:
            self.error(f"{time} ps: sync q (reset 0, reset 1) {got}, model {want}")
        clr = self.dst_in["clr"]
        valid = self.cross.dst_valid(clr) if not self.dst_in_reset else 0
        got_valid = int(dut.dst_valid_o.value)
        got_data = int(dut.dst_data_o.value)
        want_data = self.cross.data if valid else 0
        if (got_valid, got_data) != (valid, want_data):
            self.error(f"{time} ps: dst_valid_o/dst_data_o {got_valid}/{got_data:#x}, model "
                       f"{valid}/{want_data:#x}")
        if self.dst_in_reset:
            return
        self.dst_edges += 1
        self.history.append((time, "dst", clr, self.cross.req_s.q, self.cross.ack))
        if valid:
            item = self.cross.token
            if item in self.delivered:
                self.error(f"{time} ps: item {item} delivered twice")
            self.delivered.append(item)
            launch = self.launch_time.get(item)
            if launch is not None:
                self.latencies.append(self.timeline.cycles_between("dst", launch, time) - 1)
        self._snapshot(time)
        self.cross.dst_edge(clr, req_in=self.before[0])
        self.sync0.edge(self.dst_in["d"])
        self.sync1.edge(self.dst_in["d"])

    def _dst_fall(self, time: int):
        self.dst_reset.at_fall()
        if not self.dst_reset.active:
            self.dst_in_reset = False
        clr = int(self.rng.random() < self.dst_clr_rate)
        self.dst_in["clr"] = clr
        self.dut.dst_clr_i.value = clr

    def _snapshot(self, time: int):
        """The other side's flops as they were before this time: an edge of the other clock
        at the same time must not see this one's update, nor this one the other's."""
        if time != self.step_time:
            self.step_time = time
            self.before = (self.cross.req, self.cross.ack)

    def _set_d(self, time: int, value: int):
        self.dst_in["d"] = value
        self.dut.sync_d_i.value = value

    # -- running ----------------------------------------------------------------------------------
    async def start(self):
        dut = self.dut
        self.bench.init_clocks()
        # Resets high at time 0, then a real falling edge: the random initial state of every
        # flop is reset at once, before any clock edge.
        for handle in (dut.src_rst_ni, dut.dst_rst_ni):
            handle.value = Immediate(1)
        for handle in (dut.src_valid_i, dut.src_clr_i, dut.dst_clr_i, dut.sync_d_i,
                       dut.src_data_i):
            handle.value = Immediate(0)
        await Timer(500, unit="ps")
        self.bench.now = int(cocotb.utils.get_sim_time("ps"))
        self.timeline.last_time = self.bench.now
        self.src_reset.assert_now(3)
        self.dst_reset.assert_now(3)
        self.offer = False
        await self.bench.run_for("dst", 8)
        await self.bench.run_for("src", 8)
        self.offer = True

    def schedule_d(self, start: int, end: int):
        """Random changes of the synchronizer input between `start` and `end` ps."""
        time = start
        value = 0
        while time < end:
            time += self.rng.randint(200, 6000)
            value ^= 1
            self.timeline.add_event(time, "d", value)

    async def drain(self):
        self.offer = False
        self.src_clr_rate = self.dst_clr_rate = 0.0
        await self.bench.run_until(lambda: not self.queue and self.cross.src_ready()
                                   and not self.cross.req_s.q, limit_edges=20000)
        await self.bench.run_for("dst", 6)

    def check(self, what: str, expect_all: bool = True):
        if self.errors:
            raise Mismatch(f"{what}: {len(self.errors)} mismatches, first: {self.errors[0]}")
        if self.delivered != sorted(self.delivered):
            raise Mismatch(f"{what}: items delivered out of order")
        if expect_all and self.delivered != list(range(self.next_item)):
            missing = sorted(set(range(self.next_item)) - set(self.delivered))
            raise Mismatch(f"{what}: {len(missing)} items not delivered, first {missing[:5]}")


def clock_sets(seed: int):
    """(name, src clock, dst clock): slow and fast sources across 1:4 to 4:1, both drifting."""
    rng = random.Random(seed)
    sets = []
    for ratio in (0.25, 0.5, 1.0, 2.0, 4.0):
        period = random_period(rng, DST_PERIOD, ratio * 0.8, min(ratio * 1.2, 4.0)) \
            if ratio not in (0.25, 4.0) else int(DST_PERIOD * ratio) // 2 * 2 + 2
        sets.append((f"src {ratio_name(DST_PERIOD, period)}", period))
    return sets


async def run_random(dut, seed: int, src_clock, dst_clock, name: str, src_edges: int):
    env = CdcEnv(dut, src_clock, dst_clock, seed)
    await env.start()
    env.schedule_d(env.bench.now, env.bench.now + src_edges * 2000)
    await env.bench.run_for("src", src_edges)
    await env.drain()
    env.check(name)
    return env


@cocotb.test()
async def random_ratios(dut):
    """Every ratio of clock_sets, then the reverse (fast destination), random offers."""
    figures = {}
    total = 0
    for index, (name, period) in enumerate(clock_sets(3)):
        for reverse in (False, True):
            base = int(cocotb.utils.get_sim_time("ps")) + 1000
            if reverse:
                src = FixedClock("src", DST_PERIOD, base + 311)
                dst = FixedClock("dst", period, base + 97)
                label = f"dst {ratio_name(DST_PERIOD, period)}"
            else:
                src = FixedClock("src", period, base + 311)
                dst = FixedClock("dst", DST_PERIOD, base + 97)
                label = name
            env = await run_random(dut, 10 + index, src, dst, label, 1500)
            total += len(env.delivered)
            figures[label] = {"transfers": len(env.delivered),
                              "valid_edge_max": max(env.latencies),
                              "valid_edge_min": min(env.latencies),
                              "round_trip_max": max(env.round_trips or [0])}
            if max(env.latencies) != 2 or min(env.latencies) != 2:
                raise Mismatch(f"{label}: valid cycle not at the 2nd dst edge after launch: "
                               f"{min(env.latencies)}..{max(env.latencies)}")
    dut._log.info("transfers %d; %s", total, figures)
    if FIGURES:
        write_figures(FIGURES, {"random_ratios": figures})


@cocotb.test()
async def drifting_clocks(dut):
    """Both clocks drift (half-periods 250 to 4000 ps), so their ratio sweeps 1:4 to 4:1."""
    base = int(cocotb.utils.get_sim_time("ps")) + 1000
    src = DriftClock("src", 600, 250, 4000, step=7, every=4, seed=5, phase=base + 13)
    dst = DriftClock("dst", 1000, 500, 2000, step=5, every=6, seed=9, phase=base + 501)
    env = await run_random(dut, 21, src, dst, "drift", 3000)
    if min(env.latencies) != 2 or max(env.latencies) != 2:
        raise Mismatch(f"drift: valid cycle at {min(env.latencies)}..{max(env.latencies)}")
    dut._log.info("drift: %d transfers", len(env.delivered))
    if FIGURES:
        write_figures(FIGURES, {"drifting_clocks": {"transfers": len(env.delivered)}})


@cocotb.test()
async def coincident_edges(dut):
    """Clocks whose edges coincide (source 1000 ps and destination 2000 ps in phase, then
    3000 ps against 2000 ps): an edge of one clock at the time of an edge of the other sees
    the value from before it, as specified; every item delivered once."""
    total = 0
    for src_period, dst_period in ((1000, 2000), (3000, 2000), (2000, 2000)):
        base = int(cocotb.utils.get_sim_time("ps")) + 1000
        env = CdcEnv(dut, FixedClock("src", src_period, base + 2000),
                     FixedClock("dst", dst_period, base + 2000), 91, coincident=True)
        await env.start()
        await env.bench.run_for("src", 800)
        await env.drain()
        env.check(f"coincident {src_period}/{dst_period}")
        total += len(env.delivered)
    dut._log.info("coincident edges: %d transfers", total)


async def run_resets(dut, seed: int, side: str):
    rng = random.Random(seed)
    total_resets = 0
    for ratio in (0.3, 1.7, 3.6):
        base = int(cocotb.utils.get_sim_time("ps")) + 1000
        period = int(DST_PERIOD * ratio) // 2 * 2
        env = CdcEnv(dut, FixedClock("src", period, base + 77),
                     FixedClock("dst", DST_PERIOD, base + 901), seed + total_resets)
        await env.start()
        for _ in range(12):
            await env.bench.run_for("src", rng.randint(5, 40))
            when = env.bench.now + rng.randint(1, 4000)
            if side in ("src", "both"):
                env.timeline.add_event(when, "src_rst", rng.randint(1, 4))
            if side in ("dst", "both"):
                env.timeline.add_event(when + rng.randint(0, 3000), "dst_rst",
                                       rng.randint(1, 4))
            total_resets += 1
        await env.bench.run_for("src", 20)
        # After the last reset every new item must arrive: no hang.
        first_new = env.next_item
        await env.bench.run_for("src", 200)
        await env.drain()
        env.check(f"reset {side}", expect_all=False)
        new = [item for item in env.delivered if item >= first_new]
        if new != list(range(first_new, env.next_item)) or not new:
            raise Mismatch(f"reset {side}: items after the last reset not all delivered")
    return total_resets


@cocotb.test()
async def reset_source_in_operation(dut):
    await run_resets(dut, 31, "src")


@cocotb.test()
async def reset_destination_in_operation(dut):
    await run_resets(dut, 41, "dst")


@cocotb.test()
async def reset_both_in_operation(dut):
    await run_resets(dut, 51, "both")


async def run_clears(dut, seed: int, cleared: str):
    """The clear of one side while the other side is in reset, as the matrix uses it (the
    clear is the synchronized reset of the other domain; the specification supports a clear
    only then): model lockstep, no duplicate, every item after the last clear delivered."""
    rng = random.Random(seed)
    for ratio in (0.4, 2.9):
        base = int(cocotb.utils.get_sim_time("ps")) + 1000
        period = int(DST_PERIOD * ratio) // 2 * 2
        env = CdcEnv(dut, FixedClock("src", period, base + 55),
                     FixedClock("dst", DST_PERIOD, base + 1203), seed)
        await env.start()
        other = env.dst_reset if cleared == "src" else env.src_reset
        for _ in range(15):
            await env.bench.run_for("src", rng.randint(5, 40))
            other.assert_now(rng.randint(2, 6))
            # The clear follows the reset by a synchronizer's delay and outlasts it.
            await env.bench.run_for(cleared, 2)
            if cleared == "src":
                env.src_clr_rate = 1.0
            else:
                env.dst_clr_rate = 1.0
            await env.bench.run_until(lambda: not other.active, limit_edges=2000)
            await env.bench.run_for(cleared, 4)
            env.src_clr_rate = env.dst_clr_rate = 0.0
        first_new = env.next_item
        await env.bench.run_for("src", 200)
        await env.drain()
        env.check(f"clear {cleared}", expect_all=False)
        new = [item for item in env.delivered if item >= first_new]
        if new != list(range(first_new, env.next_item)) or not new:
            raise Mismatch(f"clear {cleared}: items after the last clear not all delivered")


@cocotb.test()
async def clear_source_in_reset_of_destination(dut):
    await run_clears(dut, 71, "src")


@cocotb.test()
async def clear_destination_in_reset_of_source(dut):
    await run_clears(dut, 61, "dst")
