"""cocotb tests of sp_trace_buf: capture states, pre-trigger window, modes, readout, reset."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from sp_model.config import Config, pack_cfg
from sp_model.defs import (ADDR_W, CAP_DONE, CAP_IDLE, CAP_NAMES, CAP_POST, CAP_PRE,
                           CAPMODE_ACTIVE, CAPMODE_ALL, CAPMODE_WINDOW, DATA_W, FAULT_ALL,
                           ID_W, POS_W, STAGE_W, TAP_LAYOUT, TS_W, TapRecord, mask,
                           pack_fields, pack_tap, unpack_fields, unpack_record)
from sp_model.trace import TraceModel

CLK_NS = 2
DEPTH = int(os.environ.get("SP_TB_DEPTH", "16"))
AUTO_ARM = int(os.environ.get("SP_TB_AUTO_ARM", "1"))
STATUS_LAYOUT = [("state", 2), ("valid_count", POS_W), ("oldest", POS_W), ("wptr", POS_W),
                 ("trig_index", POS_W), ("triggered", 1), ("ts", TS_W)]
REC_FIELDS = ["req", "we", "gnt", "rvalid", "addr", "wdata", "id", "rdata", "rsp_id", "fault",
              "trig", "stage", "win", "ts"]


# ------------------------------------------------------------------------------------------------
# Cover points (doc: verification plan, capture cover points)
# ------------------------------------------------------------------------------------------------
def p_class(pre_count, depth):
    if pre_count == 0:
        return "P0"
    if pre_count == 1:
        return "P1"
    if pre_count == depth:
        return "Pdepth"
    if pre_count == depth // 2:
        return "Phalf"
    return "Pother"


# IDLE is reachable only with AUTO_ARM = 0 (reset is the only way into it).
STATE_BINS = [CAP_PRE, CAP_POST, CAP_DONE] if AUTO_ARM else [CAP_IDLE, CAP_PRE, CAP_POST,
                                                              CAP_DONE]


@CoverPoint("trace.cycle.state", xf=lambda state, mode: state, bins=STATE_BINS,
            bins_labels=[CAP_NAMES[b] for b in STATE_BINS])
@CoverPoint("trace.cycle.mode", xf=lambda state, mode: mode,
            bins=[CAPMODE_ALL, CAPMODE_ACTIVE, CAPMODE_WINDOW])
def sample_cycle(state, mode):
    pass


@CoverPoint("trace.trigger.p_class", xf=lambda pc, early, first, mode: pc,
            bins=["P0", "P1", "Phalf", "Pdepth", "Pother"])
@CoverPoint("trace.trigger.early", xf=lambda pc, early, first, mode: early, bins=[True, False])
@CoverPoint("trace.trigger.first_armed_cycle", xf=lambda pc, early, first, mode: first,
            bins=[True])
@CoverPoint("trace.trigger.mode", xf=lambda pc, early, first, mode: mode,
            bins=[CAPMODE_ALL, CAPMODE_ACTIVE, CAPMODE_WINDOW])
@CoverCross("trace.trigger.p_class_x_early",
            items=["trace.trigger.p_class", "trace.trigger.early"],
            ign_bins=[("P0", True), ("P1", True)])
def sample_trigger(pc, early, first, mode):
    pass


@CoverPoint("trace.done.wrap", xf=lambda wrap, how: wrap, bins=[True, False])
@CoverPoint("trace.done.how", xf=lambda wrap, how: how,
            bins=["post_full", "trigger_full", "disarm_pre", "disarm_post"])
def sample_done(wrap, how):
    pass


@CoverPoint("trace.post.fire_in_post", vname="fired", bins=[True])
def sample_post_fire(fired):
    pass


@CoverPoint("trace.readout.arm_after_read", vname="gap", bins=[1])
def sample_arm_after_read(gap):
    pass


# ------------------------------------------------------------------------------------------------
class WatchdogError(Exception):
    pass


class Stim:
    """Inputs of one cycle."""

    def __init__(self, tap=None, fault=0, fire=0, stage=0, arm=0, disarm=0, rd=None):
        self.tap = tap if tap is not None else TapRecord()
        self.fault = fault
        self.fire = fire
        self.stage = stage
        self.arm = arm
        self.disarm = disarm
        self.rd = rd


class TraceBench:
    """Drives sp_trace_buf directly; checks status_o, eval_o, done_o and readout every cycle."""

    def __init__(self, dut, name, budget, seed=1):
        self.dut = dut
        self.name = name
        self.budget = budget
        self.depth = DEPTH
        self.rng = random.Random(seed)
        self.model = TraceModel(depth=DEPTH, auto_arm=bool(AUTO_ARM))
        self.cfg = Config.default(trace_depth=DEPTH)
        self.cycle = 0
        self.reads = deque()       # (data cycle, index, expected record or None)
        self.reads_checked = 0
        self.eval_cycles = 0
        self.last_read_cycle = None
        self.arm_cycle = None
        self.fired_in_post = False
        self.in_reset = False

    # ------------------------------------------------------------ setup
    async def start(self):
        if hasattr(self.dut, "TRACE_DEPTH"):
            try:
                depth_hdl = int(self.dut.TRACE_DEPTH.value)
                assert depth_hdl == DEPTH, f"build has TRACE_DEPTH {depth_hdl}, bench {DEPTH}"
            except (TypeError, ValueError):
                pass
        # Random initial state: flops and RAM start from random contents. rst_ni is low from
        # time 0, so the first clock edge resets every control flop.
        self.dut.clk_i.value = 0
        self.dut.rst_ni.value = 0
        self.drive(Stim())
        await Timer(CLK_NS / 8, unit="ns")
        self.dut.bench_ready.value = 1
        await Timer(CLK_NS / 2, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLK_NS, unit="ns").start(start_high=False))
        await RisingEdge(self.dut.clk_i)
        await self.hold_reset(cycles=2)

    def drive(self, stim):
        self.dut.tap_i.value = pack_tap(stim.tap)
        self.dut.fault_i.value = stim.fault & FAULT_ALL
        self.dut.fire_i.value = 1 if stim.fire else 0
        self.dut.stage_i.value = stim.stage & mask(STAGE_W)
        self.dut.cfg_i.value = pack_cfg(self.cfg)
        self.dut.arm_i.value = 1 if stim.arm else 0
        self.dut.disarm_i.value = 1 if stim.disarm else 0
        self.dut.rd_req_i.value = 0 if stim.rd is None else 1
        self.dut.rd_index_i.value = 0 if stim.rd is None else stim.rd

    def status(self):
        return unpack_fields(STATUS_LAYOUT, self.dut.status_o.value.to_unsigned())

    def where(self):
        return f"{self.name} cycle {self.cycle} (D={self.depth}, AUTO_ARM={AUTO_ARM})"

    def check_status(self, expected):
        got = self.status()
        if got != expected:
            diffs = [f"{k}: expected {expected[k]} got {got[k]}" for k in expected
                     if expected[k] != got[k]]
            raise AssertionError(f"{self.where()}: status_o mismatch: " + "; ".join(diffs)
                                 + f" (model state {CAP_NAMES[expected['state']]})")

    def tick(self):
        self.cycle += 1
        if self.cycle > self.budget:
            raise WatchdogError(f"{self.name}: cycle budget {self.budget} exceeded")

    # ------------------------------------------------------------ one cycle
    async def step(self, stim, release_reset=False):
        model = self.model
        if stim.rd is not None:
            assert model.state in (CAP_IDLE, CAP_DONE), "bench bug: trace read while capturing"
            expected = model.read(stim.rd) if stim.rd < model.valid_count else None
            self.reads.append((self.cycle + 2, stim.rd, expected))
            self.last_read_cycle = self.cycle
        self.drive(stim)
        await FallingEdge(self.dut.clk_i)
        sample_cycle(model.state, self.cfg.capture_mode)
        self.check_status(model.status())
        exp_eval = model.eval_(stim.arm, stim.disarm)
        got_eval = int(self.dut.eval_o.value)
        if got_eval != int(exp_eval):
            raise AssertionError(f"{self.where()}: eval_o expected {int(exp_eval)} got "
                                 f"{got_eval} (state {CAP_NAMES[model.state]}, arm "
                                 f"{stim.arm}, disarm {stim.disarm})")
        if exp_eval:
            self.eval_cycles += 1
        self.check_read_data()
        state_before = model.state
        written_before = model.written
        if stim.arm:
            if self.last_read_cycle == self.cycle - 1:
                sample_arm_after_read(1)
            self.arm_cycle = self.cycle
            self.fired_in_post = False
        if state_before == CAP_POST and stim.fire and exp_eval:
            self.fired_in_post = True
            sample_post_fire(True)
        model.step(stim.tap, stim.fault, stim.fire, stim.stage, self.cfg, stim.arm,
                   stim.disarm)
        if model.first_fire:
            p_count = min(max(self.cfg.pre_count, 1), self.depth)
            sample_trigger(p_class(self.cfg.pre_count, self.depth),
                           model.pre_written < p_count,
                           self.arm_cycle is not None and self.cycle == self.arm_cycle + 1
                           and written_before == 0,
                           self.cfg.capture_mode)
        got_done = int(self.dut.done_o.value)
        if got_done != int(model.done_event):
            raise AssertionError(f"{self.where()}: done_o expected {int(model.done_event)} "
                                 f"got {got_done} (state {CAP_NAMES[state_before]}, fire "
                                 f"{stim.fire}, disarm {stim.disarm}, remaining "
                                 f"{model.remaining})")
        if model.done_event:
            if stim.disarm:
                how = "disarm_pre" if state_before == CAP_PRE else "disarm_post"
            else:
                how = "trigger_full" if state_before == CAP_PRE else "post_full"
            sample_done(model.wrapped, how)
        if release_reset:
            await Timer(CLK_NS / 4, unit="ns")
            self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)
        self.tick()

    def check_read_data(self):
        while self.reads and self.reads[0][0] == self.cycle:
            _, index, expected = self.reads.popleft()
            if expected is None:
                continue
            got = self.dut.rd_data_o.value.to_unsigned()
            if got != expected:
                exp_r, got_r = unpack_record(expected), unpack_record(got)
                diffs = [f"{n}: expected {getattr(exp_r, n):#x} got {getattr(got_r, n):#x}"
                         for n in REC_FIELDS if getattr(exp_r, n) != getattr(got_r, n)]
                raise AssertionError(f"{self.where()}: rd_data_o of record {index}: "
                                     + "; ".join(diffs))
            self.reads_checked += 1
        assert not self.reads or self.reads[0][0] > self.cycle

    # ------------------------------------------------------------ reset
    async def hold_reset(self, cycles):
        """rst_ni is low: check the reset status each cycle; rst_ni rises in the second half
        of the last cycle, which is therefore the first E cycle (timestamp 0)."""
        self.model.reset()
        self.reads.clear()
        self.arm_cycle = None
        for _ in range(cycles - 1):
            self.drive(Stim())
            await FallingEdge(self.dut.clk_i)
            self.check_status(self.model.status())
            await RisingEdge(self.dut.clk_i)
            self.tick()
        await self.step(self.rand_stim(), release_reset=True)

    async def reset(self, cycles=2):
        """Assert rst_ni asynchronously in the middle of a cycle."""
        await Timer(CLK_NS / 4, unit="ns")
        self.dut.rst_ni.value = 0
        await Timer(CLK_NS / 8, unit="ns")
        self.model.reset()
        self.check_status(self.model.status())
        await RisingEdge(self.dut.clk_i)
        self.tick()
        await self.hold_reset(cycles)

    # ------------------------------------------------------------ stimulus helpers
    def rand_tap(self, p_req=0.5, p_rvalid=0.3, p_win=0.4):
        rng = self.rng
        req = 1 if rng.random() < p_req else 0
        rvalid = 1 if rng.random() < p_rvalid else 0
        win_req = 1 if rng.random() < p_win else 0
        win_rsp = 1 if rng.random() < p_win else 0
        # A consistent tap record: win = (req && win_req) || (rvalid && win_rsp).
        win = 1 if (req and win_req) or (rvalid and win_rsp) else 0
        return TapRecord(req=req, we=rng.getrandbits(1), gnt=rng.getrandbits(1), rvalid=rvalid,
                         addr=rng.getrandbits(ADDR_W), wdata=rng.getrandbits(DATA_W),
                         id=rng.getrandbits(ID_W), rdata=rng.getrandbits(DATA_W),
                         rsp_id=rng.getrandbits(ID_W), ext_trig=rng.getrandbits(1),
                         win_req=win_req, win_rsp=win_rsp, win=win)

    def rand_stim(self, p_fault=0.05, p_fire=0.0, **tap_kw):
        rng = self.rng
        fault = rng.getrandbits(6) if rng.random() < p_fault else 0
        return Stim(tap=self.rand_tap(**tap_kw), fault=fault,
                    fire=1 if rng.random() < p_fire else 0, stage=rng.getrandbits(STAGE_W))

    async def run(self, cycles, **kw):
        for _ in range(cycles):
            await self.step(self.rand_stim(**kw))

    async def arm(self):
        await self.step(Stim(arm=1, tap=self.rand_tap()))

    async def disarm(self):
        await self.step(Stim(disarm=1, tap=self.rand_tap()))

    async def fire(self, **kw):
        stim = self.rand_stim(**kw)
        stim.fire = 1
        await self.step(stim)

    async def run_until_done(self, limit=None, **kw):
        limit = limit if limit is not None else 4 * self.depth + 10
        for _ in range(limit):
            if self.model.state == CAP_DONE:
                return
            await self.step(self.rand_stim(**kw))
        raise AssertionError(f"{self.where()}: model did not reach DONE in {limit} cycles")

    async def readout(self, indices=None, then_arm=False):
        """Read every valid record (or `indices`) back-to-back and check them."""
        assert self.model.state in (CAP_IDLE, CAP_DONE)
        if indices is None:
            indices = list(range(self.model.valid_count))
        for index in indices:
            await self.step(Stim(tap=self.rand_tap(), fault=self.rng.getrandbits(6),
                                 fire=self.rng.getrandbits(1), rd=index))
        if then_arm:
            await self.arm()
        for _ in range(2):
            await self.step(self.rand_stim())

    def set_cfg(self, pre_count=None, mode=None):
        cfg = self.cfg.copy()
        if pre_count is not None:
            cfg.pre_count = pre_count
        if mode is not None:
            cfg.capture_mode = mode
        self.cfg = cfg

    def check_window(self, exp_valid, exp_trig, triggered=1):
        st = self.model.status()
        assert self.model.state == CAP_DONE
        assert st["valid_count"] == exp_valid, f"{self.where()}: model valid {st}"
        assert st["triggered"] == triggered
        if triggered:
            assert st["trig_index"] == exp_trig, f"{self.where()}: model trig {st}"
            rec = unpack_record(self.model.read(exp_trig))
            assert rec.trig == 1

    async def leave_reset_armed(self):
        """Bring the buffer to PRE whatever AUTO_ARM is."""
        if self.model.state != CAP_PRE:
            await self.arm()


async def start_bench(dut, name, budget, seed):
    bench = TraceBench(dut, name, budget, seed)
    await bench.start()
    return bench


def timeout_ns(cycles):
    return cycles * CLK_NS + 100


# ------------------------------------------------------------------------------------------------
# Directed cases
# ------------------------------------------------------------------------------------------------
@cocotb.test(timeout_time=timeout_ns(60 * DEPTH + 4000), timeout_unit="ns")
async def pre_count_classes(dut):
    """P = 0, 1, D/2, D, with enough history (wrapped ring) before the fire; full readout."""
    depth = DEPTH
    bench = await start_bench(dut, "pre_count_classes", 60 * depth + 2000, 1)
    for pre in (0, 1, depth // 2, depth, 3):
        bench.set_cfg(pre_count=pre, mode=CAPMODE_ALL)
        await bench.arm()
        await bench.run(depth + 5)                   # ring has wrapped before the trigger
        await bench.fire()
        await bench.run_until_done()
        p_count = max(pre, 1)
        bench.check_window(depth, p_count - 1)
        await bench.readout()


@cocotb.test(timeout_time=timeout_ns(40 * DEPTH + 2000), timeout_unit="ns")
async def pre_depth_across_wrap(dut):
    """P = TRACE_DEPTH after several wraps: capture stops with the trigger as the newest."""
    depth = DEPTH
    bench = await start_bench(dut, "pre_depth_across_wrap", 40 * depth + 1000, 2)
    bench.set_cfg(pre_count=depth)
    for extra in (3 * depth + 7, depth - 1, depth, depth + 1):
        await bench.arm()
        await bench.run(extra)
        await bench.fire()
        assert bench.model.state == CAP_DONE
        if extra + 1 >= depth:
            bench.check_window(depth, depth - 1)
        await bench.readout()


@cocotb.test(timeout_time=timeout_ns(60 * DEPTH + 2000), timeout_unit="ns")
async def early_trigger(dut):
    """Fire before P-1 records exist, including in the first armed cycle: shorter window."""
    depth = DEPTH
    bench = await start_bench(dut, "early_trigger", 60 * depth + 1000, 3)
    for pre, before in ((depth // 2, 3), (depth, 0), (depth // 2, 0), (1, 0), (0, 0),
                        (depth, depth - 2), (depth // 2, depth // 2 - 2)):
        bench.set_cfg(pre_count=pre, mode=CAPMODE_ALL)
        await bench.arm()
        await bench.run(before)
        await bench.fire()                           # first armed cycle when before == 0
        await bench.run_until_done()
        p_count = max(pre, 1)
        exp_valid = before + 1 + depth - p_count
        bench.check_window(exp_valid, before)
        assert bench.model.oldest == 0
        await bench.readout()


@cocotb.test(timeout_time=timeout_ns(30 * DEPTH + 2000), timeout_unit="ns")
async def auto_arm_reset(dut):
    """Leaving reset: PRE with AUTO_ARM = 1 (the first fault is captured), IDLE with 0."""
    depth = DEPTH
    bench = await start_bench(dut, "auto_arm_reset", 30 * depth + 1000, 4)
    expected = CAP_PRE if AUTO_ARM else CAP_IDLE
    assert bench.status()["state"] == expected, f"state after reset {bench.status()}"
    if AUTO_ARM:
        # Reset configuration: half the ring before the trigger, capture every cycle.
        await bench.run(5)
        await bench.fire(p_fault=1.0)
        await bench.run_until_done()
        # The cycle in which rst_ni rises is the first E cycle: 6 records before the fire.
        bench.check_window(6 + 1 + depth - depth // 2, 6)
        await bench.readout()
    else:
        # IDLE: nothing evaluated, fires and DISARM change nothing, reads see count 0.
        await bench.run(10, p_fire=0.5)
        await bench.disarm()
        await bench.run(3, p_fire=1.0)
        assert bench.model.state == CAP_IDLE and bench.model.valid_count == 0
        await bench.step(Stim(rd=0))
        await bench.run(2)
        await bench.arm()
        await bench.run(4)
        await bench.fire()
        await bench.run_until_done()
        await bench.readout()
    # Reset again from DONE and from POST: back to the reset state.
    await bench.reset(cycles=2)
    assert bench.status()["state"] == expected
    await bench.leave_reset_armed()
    await bench.run(depth + 3)
    await bench.fire()
    await bench.run(2)
    await bench.reset(cycles=1)
    await bench.run(20)


@cocotb.test(timeout_time=timeout_ns(60 * DEPTH + 3000), timeout_unit="ns")
async def capture_modes(dut):
    """Modes ALL, ACTIVE, WINDOW on sparse traffic; fire cycles are always written."""
    depth = DEPTH
    bench = await start_bench(dut, "capture_modes", 60 * depth + 2000, 5)
    for mode in (CAPMODE_ACTIVE, CAPMODE_WINDOW, CAPMODE_ALL):
        for pre in (depth // 2, depth, 1):
            bench.set_cfg(pre_count=pre, mode=mode)
            await bench.arm()
            await bench.run(2 * depth, p_req=0.2, p_rvalid=0.1, p_win=0.2, p_fault=0.05)
            # A fire on an idle cycle with no fault: written anyway.
            await bench.step(Stim(tap=TapRecord(addr=0x1234), fault=0, fire=1, stage=1))
            # Fires in POST on non-qualifying cycles too.
            for _ in range(3):
                if bench.model.state != CAP_POST:
                    break
                await bench.run(2, p_req=0.0, p_rvalid=0.0, p_win=0.0, p_fault=0.0)
                if bench.model.state == CAP_POST:
                    await bench.step(Stim(tap=TapRecord(), fault=0, fire=1, stage=2))
            await bench.run_until_done(limit=40 * depth, p_req=0.2, p_rvalid=0.1, p_win=0.2)
            await bench.readout()


@cocotb.test(timeout_time=timeout_ns(40 * DEPTH + 2000), timeout_unit="ns")
async def disarm_cases(dut):
    """DISARM in PRE (before and after a wrap) and in POST; DISARM in DONE/IDLE is a no-op."""
    depth = DEPTH
    bench = await start_bench(dut, "disarm_cases", 40 * depth + 1000, 6)
    bench.set_cfg(pre_count=depth // 2, mode=CAPMODE_ALL)
    for before in (0, 5, depth + 3):
        await bench.arm()
        await bench.run(before)
        await bench.disarm()
        assert bench.model.state == CAP_DONE and bench.model.triggered == 0
        await bench.readout()
    for post in (1, depth // 4):
        await bench.arm()
        await bench.run(depth + 1)
        await bench.fire()
        await bench.run(post)
        await bench.disarm()
        assert bench.model.state == CAP_DONE and bench.model.triggered == 1
        await bench.disarm()                         # DONE: no change
        await bench.run(3, p_fire=1.0)               # fires in DONE: nothing written
        await bench.readout()
    # ARM from PRE and from POST re-arms at once.
    await bench.arm()
    await bench.run(4)
    await bench.arm()
    await bench.run(depth + 2)
    await bench.fire()
    await bench.run(1)
    await bench.arm()
    await bench.run(3)
    await bench.fire()
    await bench.run_until_done()
    await bench.readout()


@cocotb.test(timeout_time=timeout_ns(30 * DEPTH + 2000), timeout_unit="ns")
async def fires_in_post(dut):
    """Fires in POST are marked and written but do not move the window."""
    depth = DEPTH
    bench = await start_bench(dut, "fires_in_post", 30 * depth + 1000, 7)
    for pre in (depth // 2, 1):
        bench.set_cfg(pre_count=pre)
        await bench.arm()
        await bench.run(depth + 2)
        await bench.fire()
        while bench.model.state == CAP_POST:
            await bench.run(1, p_fire=0.4)
        bench.check_window(depth, max(pre, 1) - 1)
        marks = sum(unpack_record(bench.model.read(r)).trig
                    for r in range(bench.model.valid_count))
        assert marks >= 2, "bench: no fire in POST"
        await bench.readout()


@cocotb.test(timeout_time=timeout_ns(30 * DEPTH + 2000), timeout_unit="ns")
async def arm_after_read(dut):
    """ARM in the cycle after a readout read: the read returns the old record."""
    depth = DEPTH
    bench = await start_bench(dut, "arm_after_read", 30 * depth + 1000, 8)
    for last in (depth - 1, 0, depth // 2):
        bench.set_cfg(pre_count=depth // 2)
        await bench.leave_reset_armed()
        if bench.model.state == CAP_DONE:
            await bench.arm()
        await bench.run(depth + 1)
        await bench.fire()
        await bench.run_until_done()
        await bench.readout(indices=[0, 1, last], then_arm=True)
        # Capture runs right after: its first records must not be disturbed by the read.
        await bench.run(depth // 2)
        await bench.fire()
        await bench.run_until_done()
        await bench.readout()


@cocotb.test(timeout_time=timeout_ns(60 * DEPTH + 3000), timeout_unit="ns")
async def no_loss(dut):
    """Mode ALL: every evaluated cycle is a record; timestamps of the ring are consecutive."""
    depth = DEPTH
    bench = await start_bench(dut, "no_loss", 60 * depth + 2000, 9)
    for pre in (depth // 2, depth, 1):
        bench.set_cfg(pre_count=pre, mode=CAPMODE_ALL)
        await bench.arm()
        bench.eval_cycles = 0
        await bench.run(3 * depth + 1, p_req=0.1, p_rvalid=0.1)
        await bench.fire()
        while bench.model.state != CAP_DONE:
            await bench.run(1, p_fire=0.1)
        assert bench.model.written == bench.eval_cycles, \
            f"{bench.where()}: {bench.model.written} records of {bench.eval_cycles} cycles"
        # Independent of the record check: consecutive timestamps, one record per cycle.
        stamps = [unpack_record(bench.model.read(r)).ts for r in range(depth)]
        assert all(b == a + 1 for a, b in zip(stamps, stamps[1:])), "ring not gap-free"
        await bench.readout()


@cocotb.test(timeout_time=timeout_ns(30000), timeout_unit="ns")
async def reset_in_operation(dut):
    """rst_ni asserted in PRE, POST and DONE and during readout; counts and ts restart."""
    depth = DEPTH
    bench = await start_bench(dut, "reset_in_operation", 29000, 10)
    for phase in ("pre", "post", "done", "readout", "pre", "post"):
        bench.set_cfg(pre_count=bench.rng.randrange(depth + 1),
                      mode=bench.rng.choice([0, 1, 2]))
        await bench.leave_reset_armed()
        if bench.model.state == CAP_DONE:
            await bench.arm()
        await bench.run(bench.rng.randrange(1, 2 * depth))
        if phase != "pre":
            await bench.fire()
        if phase in ("done", "readout"):
            await bench.run_until_done(limit=100 * depth)
        if phase == "post" and bench.model.state == CAP_POST:
            await bench.run(1)
        if phase == "readout":
            for index in range(min(3, bench.model.valid_count)):
                await bench.step(Stim(rd=index))
        await bench.reset(cycles=bench.rng.randrange(1, 4))
        # Only the cycle in which rst_ni rose can have been written since.
        assert bench.model.written <= (1 if AUTO_ARM else 0)
        await bench.run(5)


async def random_run(bench, cycles):
    """Random ARM/DISARM/fire/configuration with full or partial readouts in DONE."""
    rng = bench.rng
    depth = bench.depth
    while bench.cycle < cycles:
        state = bench.model.state
        if rng.random() < 0.0015:
            await bench.reset(cycles=rng.randrange(1, 3))
            continue
        if rng.random() < 0.03:
            pre = rng.choice([0, 1, depth // 2, depth, rng.randrange(depth + 1)])
            bench.set_cfg(pre_count=pre, mode=rng.choice([0, 0, 1, 2]))
        if state in (CAP_IDLE, CAP_DONE):
            roll = rng.random()
            if state == CAP_DONE and roll < 0.5 and bench.model.valid_count:
                count = bench.model.valid_count
                if rng.random() < 0.5:
                    indices = list(range(count))
                else:
                    indices = [rng.randrange(count) for _ in range(rng.randrange(1, 6))]
                await bench.readout(indices=indices, then_arm=rng.random() < 0.5)
            elif roll < 0.8:
                await bench.arm()
            else:
                await bench.run(rng.randrange(1, 4), p_fire=0.3)
        else:
            roll = rng.random()
            if roll < 0.003:
                await bench.disarm()
            elif roll < 0.005:
                await bench.arm()
            else:
                p_fire = rng.choice([0.0, 0.002, 0.02, 0.2])
                await bench.run(rng.randrange(1, 8), p_fire=p_fire,
                                p_req=rng.random(), p_rvalid=rng.random() * 0.5)


@cocotb.test(timeout_time=timeout_ns(30000), timeout_unit="ns")
async def random_long_a(dut):
    """Random long run, seed A."""
    bench = await start_bench(dut, "random_long_a", 30000, 101)
    await random_run(bench, 25000)
    dut._log.info("random_long_a: %d reads checked", bench.reads_checked)


@cocotb.test(timeout_time=timeout_ns(30000), timeout_unit="ns")
async def random_long_b(dut):
    """Random long run, seed B."""
    bench = await start_bench(dut, "random_long_b", 30000, 202)
    await random_run(bench, 25000)
    dut._log.info("random_long_b: %d reads checked", bench.reads_checked)


@cocotb.test(timeout_time=timeout_ns(200), timeout_unit="ns")
async def watchdog_fires(dut):
    """The cycle watchdog itself: a run past its budget must fail."""
    bench = TraceBench(dut, "watchdog_fires", 10, 0)
    try:
        await bench.start()
        await bench.run(50)
    except WatchdogError:
        return
    raise AssertionError("the cycle watchdog did not stop an over-budget run")


@cocotb.test()
async def coverage_closure(dut):
    """After the whole list in one run: every capture cover point was hit."""
    coverage_db.report_coverage(dut._log.info, bins=True)
    out = os.environ.get("SP_TB_COVERAGE_FILE")
    if out:
        coverage_db.export_to_yaml(out)
    missing = []
    for name in ("trace.cycle.state", "trace.cycle.mode", "trace.trigger.p_class",
                 "trace.trigger.early", "trace.trigger.first_armed_cycle",
                 "trace.trigger.mode", "trace.trigger.p_class_x_early", "trace.done.wrap",
                 "trace.done.how", "trace.post.fire_in_post",
                 "trace.readout.arm_after_read"):
        item = coverage_db[name]
        if item.coverage < item.size:
            missing.append(f"{name}: {item.coverage}/{item.size} "
                           f"{[b for b, hits in item.detailed_coverage.items() if not hits]}")
    assert not missing, "cover points not hit: " + "; ".join(missing)
